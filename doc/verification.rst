Verification
============

Running the tests
-----------------

You run every test suite of the project with ``make test``. It calls ``dv/run_tests.sh``, which first runs the builds that several suites share and then runs the suites of ``dv/suites.txt`` side by side, three at a time (``TRN_TEST_JOBS`` sets the number). Each suite writes its output to its own log in ``build/tests/``, and the runner prints a line when a suite starts and the whole log when it ends, so the output of two suites is never mixed. Build products go under ``build/`` (set ``BUILD`` to move them).

Each line of ``dv/suites.txt`` is one suite, a shell command that is run from the repository root. Blank lines and lines that start with ``#`` are skipped. A line that starts with ``build:`` is a shared build, for example the reference model or the top-level and two-chain testbenches. The builds run one after the other before any suite starts, because two suites that build the same files at once would corrupt them. A failed build counts as one failed test named ``build_N``, and the suites still run. The suites are listed longest first, so that the ``ci`` set and the measurements start at once. A suite must follow these rules:

- It prints one line ``PASS name`` or ``FAIL name`` for every test it runs, with the test name as the second word. Any text may follow the name.
- Test names are unique across all suites.
- It exits with a non-zero status when it could not build or run.
- It finishes within 60 minutes while the other suites run beside it (``TRN_SUITE_TIMEOUT`` in seconds changes the limit).

A suite that exits non-zero, times out or prints no result line counts as one failed test, named ``suite_N`` after its line number among the suites, and its log is kept in ``build/tests/``. The runner also prints the wall-clock and CPU time of every suite. You can give suite commands as arguments to ``dv/run_tests.sh`` instead, and their logs then go to ``build/tests/given``, which is how ``make coverage`` runs.

A test that is known to fail is listed in ``dv/known_failures.txt``, one name per line with the reason after a ``#``. Such a test is still run and reported, but its failure does not fail the run. When a listed test passes, the summary says so, and you should remove it from the list.

The run ends with one line of the form ``N passed, M failed``, where ``M`` counts the failures that are not listed as known, and ``make test`` fails when ``M`` is not zero.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` is the check that every landing must pass. It installs the Debian and Python packages it needs, checks the tools, and runs ``make lint``, ``make test``, ``make coverage``, ``make elab``, ``make formal`` and ``make mutants`` in that order. It prints the time each target took and fails as soon as one of them fails. It passes with an empty ``HOME``. These times were taken on a machine of 8 cores:

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Time
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the common cells and on the simulation and synthesis builds
     - 25 s
   * - ``make test``
     - The suites of ``dv/suites.txt``: model self-test, AES polarity and payload coding checks, register header check, the SEC-DED, RAM, matched filter, CIR RAM, AES, threshold table and Viterbi benches, the ``ci`` set and the four measurements of the top-level testbench, and the two-chain testbench
     - 16.2 min
   * - ``make coverage``
     - Merges the coverage data of the runs of ``make test`` and reports it per unit (see Coverage)
     - 4 s
   * - ``make elab``
     - Yosys ``read_slang`` of the synthesis build with the latch, loop and driver checks
     - 11 s
   * - ``make formal``
     - The SymbiYosys proofs and covers of ``dv/formal`` (see Formal proofs)
     - 2.5 min
   * - ``make mutants``
     - Every row of the mutant table against its own test, with the proofs of the rows that survive (see Mutants)
     - 9.4 min for 39 rows, four rows at a time

The times come from the ``.ci/run`` of this release on a clean clone with an empty ``HOME``, on an otherwise idle machine of 8 cores with ``TRN_TEST_JOBS=2``, 28.9 min in all. ``make test`` ended 519 passed, 0 failed, with the twelve listed known failures, and ``make mutants`` 39 passed, 0 failed (31 killed, 8 proved equivalent).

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
     - The 200-frame measurements, also part of ``make test``
   * - ``make -f dv/tb/Makefile measure-acq``, ``measure-timing``, ``measure-sts``, ``measure-pld``, ``measure-cfo``, ``measure-recovery``
     - One measurement each, also ``make measure-acq``, ``make measure-timing``, ``make measure-sts``, ``make measure-pld`` and ``make measure-cfo`` at the top level
   * - ``make -f dv/tb/Makefile dual``
     - The cases of set ``dual`` on the two-chain testbench (see Two-chain testbench), part of ``make test``
   * - ``make -f dv/tb/Makefile cover-points``
     - The cover points of the test plan over the data of the last ``ci`` run (see Cover points), also ``make cover-points`` at the top level
   * - ``make -f dv/tb/Makefile sweep-sts``
     - The strong-signal early-copy sweeps (see Early copies at a high signal level), also ``make sweep-sts``, not part of ``make test``

To run a single case, use ``build/venv/bin/python dv/tb/run_case.py dv/tests/cases/NAME.json``. The case's stimulus, script and log are kept in ``build/tb/cases/NAME``. With ``--model-only`` the runner skips the simulation and judges the reports of the reference model alone, which it runs on the same pins through the testbench's RF stage and ADC from arm time 0. That mode takes only cases without their own command list and checks nothing that needs the testbench log, and you use it to measure the model before the RTL follows a change of the specification.

Test flow
~~~~~~~~~

A test case is a JSON file in ``dv/tests/cases``. It lists register values, testbench settings, checks and the stimulus segments, one per attempt. ``dv/tb/run_case.py`` generates the segments with ``dv/gen/trn_gen.py``, writes a command script for the testbench, runs the simulation, and judges the log against the generator's truth. It prints one ``PASS`` or ``FAIL`` line per case. By default each segment is played from the first sample of its attempt: the testbench arms the block, and the segment starts on the pins in the cycle ``TRN_ARM_LAT`` cycles after the arm write, so the truth is known relative to the arm time. Cases with their own command list (aborts, resets, RAM errors, automatic re-arm, a full output FIFO, CIR hold) place segments explicitly. Such a list can also change the ``m_axis_tready`` rate, arm with no stimulus, write an ``ARM`` that must be ignored, and poll a register until its masked value matches. It can place an abort or a reset a given number of cycles after the access phase of the last arm, hold an APB window read across a reset, read either window in random order with random ``paddr[1:0]`` and a gap between reads, check the ``irq`` pin, wait for a report with a given code, and clear ``IRQ_STATUS.SYNC`` with a time base sync placed a given number of cycles from the clear. A case can also have the runner draw random host traffic for every attempt (``host_traffic``) or sweep the whole register table (``register_sweep``). The expected report codes of such a case may name alternatives (``PATH_MISMATCH|STS_QUALITY``), a code that repeats one or more times (``CIR_HELD+``) and codes that repeat any number of times, none included (``SFD_TIMEOUT|ACQ_TIMEOUT*``). The step ``load_next N`` writes the registers of the next frame of segment ``N`` (see Stimulus) without a commit, and it returns every register that only the first frame's attempt changed to the case value. With ``commit_on_error 1`` the testbench acts as a host that writes ``STS_COMMIT`` as soon as word 0 of an error report other than ``TRN_ERR_ABORTED`` is taken from the stream (two cycles later with ``m_axis_tready`` high, so in ``E+5``). The automatic re-arm in ``E+18`` therefore copies a fresh set, and every re-armed attempt can receive the next frame. ``wait_play`` waits until the segment on the pins has ended, and ``drain`` until every report has been scored.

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
   * - Residual carrier offset
     - ``residual_hz`` added to the carrier offset from preamble symbol ``residual_symbol`` on, phase-continuous, with the sample drift unchanged. With ``"residual_at": "nco_load"`` the residual starts at the sample where the block loads its NCO with the carrier estimate, so the tracking loop sees it exactly as an error of that estimate. ``dv/tb/run_case.py`` finds that sample by running the reference model on the frame without the residual, because every sample before the load is the same with or without it
   * - Level steps
     - The whole input, signal and noise, scaled from a given sample on, which makes the AGC step
   * - Pulse level
     - ``level_symbol`` scales every pulse of the frame from that preamble symbol on by ``level_ratio``, the SFD and STS included. Whole pulses are scaled, and the noise keeps its level
   * - Noise window
     - A segment with ``"signal": false`` carries the registers of its frame but noise alone, so the receiver searches for that code in a window with no frame
   * - Wrong key
     - ``wrong_key`` programs the receiver with a random key that differs from the one the frame was sent under (``rx_key`` gives it explicitly)
   * - Counter offset
     - ``counter_offset`` sends the STS under ``V + offset`` while the receiver is programmed with ``V``, so an offset of 1 shifts the sequence by one block
   * - Early copy
     - ``early_copy`` adds the preamble and SFD once more on a single path ``distance_m`` (3 m by default, 9.99 samples) ahead of the first path, ``gain_db`` relative to it, with its own phase and no STS. With ``parts`` set to ``preamble`` the copy stops before the SFD
   * - Code registers
     - ``zero_chips_as_10`` writes the listed zero chips of the code, or ``all`` of them, as 10 in ``CODE0`` to ``CODE7`` instead of 00. Both read as a zero chip
   * - Next frame
     - ``next`` places a second frame of its own configuration, key and counter in the same segment, ``after`` samples after the last pulse of the first frame (the last STS pulse, or the last payload pulse), with its own channel and phase and the amplitude of the first frame unless it gives one. The noise covers both frames, and the segment is lengthened to hold the next frame and a tail of ``3P``. A ``random`` field named ``next.after`` draws that distance. A first frame with a negative ``delay`` starts before the segment, so the attempt is armed in the middle of that frame. The truth gives the next frame's first path, marker and registers under ``next``. ``post`` lists symbols that the first frame sends after its SFD, so ``[1, 1, 1]`` sends three more preamble symbols before the gap and the STS
   * - Payload
     - ``payload`` (a list of data octets, or a count of random ones) sends a payload after the STS with ``burst`` pulses per coded bit, through the same channel, carrier offset and drift as the rest of the frame. ``length_octet`` sends another length octet than the data imply, and ``crc_error`` is XORed into the CRC that is sent. ``rx_payload`` sets ``PLD_EN`` of the receiver apart from what the frame carries. A segment entry can also draw a field from a list with ``choose`` and an integer from a range with ``random_int``, once per repeat, from the case seed. The truth lists the data octets, the length octet and the CRC sent

A segment entry with ``draws`` keeps only the repeats of the listed numbers. Every repeat is still drawn from the case seed, so a kept repeat equals the same repeat of the entry without ``draws``, and a short case can replay single draws of a measurement.

The stimulus file holds the analog complex samples at the ADC input before the RF gain stage, as little-endian 16-bit pairs with 256 counts per ADC step. The truth file gives for every segment the first-path delay, the ranging marker's position in samples from the segment start, and the frame registers to program.

The testbench models the RF stage and the ADC. A code that appears on ``rf_gain`` in cycle ``c`` applies to the samples on the pins from cycle ``c + SETTLE`` on, with amplitude gain ``10^((g-16)/10)``. The product is rounded to the nearest integer (halves up) and limited to -32 and +31. Outside a segment the pins carry zero or, if the case asks for it, white noise.

Time base and host
~~~~~~~~~~~~~~~~~~

At power-up ``rst_n`` falls before the first clock edge. Note that a synchronized reset net that starts low in simulation never falls, so the flops behind it take their reset only at the first rising edge, and no reset check looks at that first edge.

The time base starts at 0xFF_FFF0_0000, so it wraps during every test, and adds 192 per cycle. A case can load it with a sync pulse. The APB host drives its transfers on the falling clock edge and can split every register write into random byte strobes, preceded at random by a write with all strobes clear. By default the AXI4-Stream sink drives ``m_axis_tready`` in random runs: high for 1 to 64 cycles, then low for 1 to 64 cycles or, in one low run of eight, for 100 to 400 cycles. The runs come from a generator of their own, seeded from the case seed, so they do not move when another process draws a number. A case can instead set a fixed probability of ``m_axis_tready`` per cycle, or hold it low. For every case the runner prints the seed of the random initial state and of the ``m_axis_tready`` runs, and the testbench prints both at its start (``TB_SEED``).

Scoreboard
~~~~~~~~~~

The testbench records the pins of every cycle (samples, ``tb_sync``, ``tb_time`` and ``rf_gain``). When a report packet arrives, it finds the attempt's first-sample cycle from the arm time in words 2 and 3. For an attempt armed by the host, that cycle must be exactly ``TRN_ARM_LAT`` cycles after the access phase of the arm write. It then loads the register image in force at the arm into the model, arms the model with the arm time, and pushes every recorded cycle from the first sample on until the model has decided. The ``rf_gain`` of every pushed cycle must equal the model's, and the 16 report words must equal the model's bit for bit. Only the attempt number is masked, because the model counts its own arms. The testbench checks the attempt number itself against the reports since reset. After a successful attempt the case can read the preamble CIR window over APB, ``P`` taps, and compare every word with the model's committed CIR. In the same way it can read the STS CIR window at 0x1000 (512 words) and compare it with the model's window. That check needs a window that the model knows exactly, so it fails when the last scored attempt ended inside its window. The preamble check follows every attempt that is expected to succeed in a case that sets ``cir``. The STS check follows every attempt of a case that sets ``sts``, or ``cir`` when ``sts`` is not given, and a segment can turn it off with ``"expect": {"sts": false}``. In the ``ci`` set that makes 70 STS window comparisons in 36 cases, with AGC steps, multipath and drift among them.

The register image that is loaded into the model covers ``FRAME`` to ``STS_COUNTER3``, ``STS_CFG``, ``TRK_STEP`` and ``TRK_LIMIT``. Every attempt of a case is preceded by a write of ``STS_COMMIT``, unless the case sets ``"sts_commit": false``. The testbench logs each commit and replays the commits up to the arm cycle into the model before it arms it, because a commit only sets the fresh flag.

Aborted attempts are not compared with the model, because the model has no abort in its pin interface. Attempts with RAM errors planted through ``inject`` are not compared either, because the model does not see the RAM, unless the case plants a double-bit word with ``inject_at``, whose tap and sample the model is told, and neither is an attempt that ends with the CIR-held error, because the model is not told of the hold. All of them are checked for their outcome code and state. After a CIR-held error the model keeps the committed CIR of the last compared attempt, so the held CIR is still read back against it.

The packet checks are: the 0xA5 marker, ``m_axis_tlast`` exactly on the last word of the length given by word 0, and ``m_axis_tkeep``. The packet must have as many words as the model's, and every payload word and its ``m_axis_tkeep`` must equal the model's. The testbench also records the payload tracking events on ``pld_trk_*`` inside ``trn_rx``, the front end's tracking input, and every event of a compared attempt must equal the model's in its index relative to the first sample and in both parts of its vector. The events belong to the attempt whose ``seq_arm_index`` they carry, so a report that the stream holds back until a later attempt has run still gets its own. The runner also compares the payload of every ``TRN_OK`` report with the octets the generator sent, and checks that a length or CRC error carries the length octet sent in word 15 and no payload words. ``PLD_CFG`` is loaded into the model with the other configuration registers. A case that sets ``pld_status`` reads ``PLD_STATUS`` after every attempt and compares it with the model's payload status. The cases ``pld_lengths``, ``pld_bursts``, ``pld_length_invalid``, ``pld_crc_error``, ``pld_noisy_multipath``, ``pld_soft_shift``, ``pld_enable_mismatch``, ``pld_random`` and ``pld_fast_ppm`` set it. A report of an attempt with ``PLD_EN`` clear must carry no payload fields. With ``TRN_TB_PLUSARGS=+pld_trace`` in the environment of ``run_case.py``, the testbench prints the soft pairs at the decoder ports and the payload tracking events of the block, and after each scored attempt those of the model, so that you can find the first coded bit where the two part. The script command ``check_fp_drift`` compares all 32 bits of ``FP_DRIFT`` with the model's drift correction of the preamble timestamp, and ``check_nco`` compares ``NCO_STATUS`` with the model's final frequency word. ``check_nco`` needs the last tracking event of the attempt more than 21 cycles before ``seq_stop``, because the block drops a later update while the model keeps it. It prints that distance and fails when it is 21 cycles or less. Each command can also require a sign of the correction or a least size of the tracking correction, so that the case fails when its frame no longer reaches the condition it was written for. A cycle watchdog ends a test that runs too long, and the runner fails it.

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
     - ``pslverr`` and ``prdata`` are zero while ``pready`` is low, ``prdata`` is zero with ``pslverr``, a register access has no wait state, a window read has at most 16, and read data is known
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
   * - ``acq_strong_l31``
     - ci
     - Twelve strong frames of L = 31, S = 4 (about 33 dB per symbol) at delays spread over four symbols, so that the pass boundary falls at every part of the first symbol, detector registers at reset values: every frame ends in success with its timestamp within 15 cm
   * - ``acq_preamble_test_retry``
     - ci
     - Two frames of L = 31, S = 4 with a 1,024-pulse STS, pulse peak 12 in 0.99 rms of noise. The receiver is armed 1,256 samples before the last STS pulse of the first frame, which is sent under another key, and the second frame starts 1,500 samples after that pulse. The first detection candidate, on the last STS pulses, is strong and fails the preamble test, and the candidate on the second frame's preamble passes. That frame is received in the same attempt with its timestamp within 15 cm of its marker and its report and STS window equal to the model. The testbench counts exactly one ``acq_srch_restart`` pulse for every candidate that the model logs, and the model must reject at least one candidate before the frame
   * - ``acq_weak_candidate``
     - ci
     - Frames 15, 24 and 75 of ``measure_acq`` (L = 127, 32 symbols at 0 dB per symbol), whose detection candidate is weak, so it passes without the preamble test and the accumulator runs no preamble check. Every frame must be detected by the definition of ``measure_acq`` (see Accumulated SNR and the detector), with its report equal to the model. In the model they end in the false SFD, the SFD timeout after 45 coherent passes and the preamble quality error. Without the weak rule the test drops each candidate and the attempt ends in the acquisition timeout
   * - ``acq_agc_steps_noise``
     - ci
     - Twenty noise-only windows of the measurement length at 2.0 rms with the AGC on at its reset band, so that the gain steps up at least four times in every search (eight in this case): every window ends in the acquisition timeout. Without the restart of the pass statistics after an up step, the model acquires falsely in 19 of the 20 windows
   * - ``acq_agc_extend_late``
     - ci
     - Two 6 dB up steps in search with ``SETTLE`` 213 and L = 16, S = 4. The second window ends 30 samples after the first pass at or after ``R`` of the first step has opened, and its tag of 1,839 lies 32 samples inside ``idx[e] + 3*SETTLE + 81``, so the range is extended and that pass takes no decision. The frame is detected in search pass 18 and received with exactly two steps, report and both CIRs equal to the model. A model that extends only before that pass opens detects in pass 12
   * - ``acq_agc_extend_bound``
     - ci
     - The same frame and steps with ``HOLDOFF`` 15, which places the second tag at 1,869, the last tag position at or below the bound of 1,871 (a unit of ``HOLDOFF`` moves the tag by 3 samples). The range is extended, and the frame is detected in search pass 18 and received with exactly two steps, report and both CIRs equal to the model
   * - ``acq_agc_own_range_bound``
     - ci
     - The same with ``HOLDOFF`` 16, which places the second tag at 1,872, one sample past the bound. The step starts a range of its own, and the frame is detected in search pass 12 and received with exactly two steps, report and both CIRs equal to the model
   * - ``acq_quiet_noise_l127``, ``acq_quiet_noise_l31``
     - ci
     - Twenty noise-only windows each at 0.35 rms with L = 127 and at 0.4 rms with L = 31, AGC off and detector registers at reset, where the mean search magnitude is below one: every window ends in the acquisition timeout. With a floor limit of 4 instead of 64, the model acquires falsely in all 40 windows
   * - ``arm_ahead_0us``, ``arm_ahead_20us``, ``arm_ahead_100us``
     - ci
     - Ten frames each of L = 127, S = 4 at 30 dB accumulated SNR in noise, armed 0, 20 or 100 us plus up to one symbol before the preamble, detector registers at reset values: every frame ends in success with its timestamp within 15 cm
   * - ``gain_step_up_accum``
     - ci
     - Constant input level, ``INIT_GAIN`` 4 codes below the AGC target, a 256-sample window and a hold-off of 1,792 cycles: one up step in search and one after six committed passes, which freezes the AGC. Exactly two steps, bit-exact with the model, CIR read back
   * - ``gain_step_cfo_forced``
     - ci
     - The frame of ``gain_step_up_accum`` with ``acq_detect`` forced in ``SEARCH`` right after the arm, so that the up step in search falls in ``CFO``, which otherwise lasts one cycle. Exactly two steps, report and CIR equal to the model
   * - ``gain_step_down_accum``
     - ci
     - The same from 3 codes above the target: one down step in search and one after six commits, and the freeze holds back the third
   * - ``gain_step_refill``
     - ci
     - As ``gain_step_up_accum`` with a hold-off of 1,200 cycles: steps in search, in the refill symbol before coherent start (pass 0 is erased before any commit) and after 14 commits
   * - ``gain_step_two_close``
     - ci
     - Constant input level with the AGC on target through the preamble and a hold-off of one cycle. The two empty symbols that open the SFD pattern 0,0,+1,-1,+1,-1,-1,+1 give two up steps 300 samples (1.2 P) apart after 23 commits, so both ratios meet in the pending scale of the next commit
   * - ``gain_step_single``, ``gain_step_double``
     - ci
     - Steps made by a change of the input level itself: +6 dB and -10 dB in mid-accumulation, and two +5 dB changes 1.2 P apart. This is how an AGC step during the preamble happens on air, and every frame must be received, so the commit test and the SFD detector must not depend on the level of new passes against the reference
   * - ``level_drop_late``
     - ci
     - The -10 dB drop of ``gain_step_single``, which the AGC does not step on, at the start of the second-last preamble symbol, with the SFD pattern 0,0,+1,-1,+1,-1,-1,+1: the frame must be received
   * - ``gain_steps_erase_passes``
     - ci
     - A noise-free frame (L = 31, S = 4, 28 preamble symbols, the SFD pattern 0,+1,0,-1,+1,0,0,-1, a 1,024-pulse STS) at -15.3 ppm with the AGC on (``AGC_CFG`` 0x00100181, ``AGC_TARGET`` 0x00280100, ``AGC_TIMING`` 0x00070022), pulse peak 12 at gain code 16 and 2.5 times larger from preamble symbol 15 on. Chip 0 of the preamble reaches the pins about 1,722 samples after the arm write, so the gain steps erase coherent passes 0 to 6. The erased passes must not end the attempt, and the frame must be received with its report equal to the model and its timestamp within 15 cm, which holds only when the SFD is found on its last symbol (pass 20). Two more segments move the rise to preamble symbols 12 and 18
   * - ``sfd_pattern_agc``
     - ci
     - SFD pattern 0,+1,0,-1,+1,0,0,-1 at high SNR with the AGC on
   * - ``first_pass_gain_step``
     - ci
     - An AGC step in the first search pass after reset, RAM from random contents
   * - ``ppm_long_preamble``
     - ci
     - +40 and -40 ppm with a 1,024-symbol preamble
   * - ``carrier_residual_sweep``
     - ci
     - Single-path frames with 64-symbol preambles at 5 dB CIR peak-to-noise per symbol (``pnr_db`` 5 at ``pnr_symbols`` 1) and random offsets in +-40 ppm, with a residual of -40 to +40 kHz added from the NCO load sample on (11 values, two frames each). The residual that the loop must pull in is the true offset less the estimate of report word 3. Every frame whose residual lies within the pull-in range of +-20 kHz of the front-end specification must acquire and give a timestamp within 30 cm of the truth
   * - ``carrier_residual_sweep_8db``
     - ci
     - The same sweep at 8 dB per symbol, the operating point of ``measure_timing``
   * - ``carrier_ppm_extremes``
     - ci
     - Four-path channels at exactly +40 and -40 ppm, four frames each, at the operating point of ``measure_timing`` (32-symbol preambles, 20 dB over 18 symbols): every frame gives a timestamp within 30 cm
   * - ``drift_fraction``
     - ci
     - Noise-free single-path frames at +15, -15, +40 and -40 ppm with 64-symbol preambles, three delays each: every timestamp within 3 cm of the truth, which needs the fractional drift over the accumulation corrected
   * - ``fp_drift_negative``
     - ci
     - A frame at -30 ppm whose preamble timestamp gets a drift correction of -31 in the model. ``FP_DRIFT`` must read 0x0000FFE1, with the correction in ``DRIFT`` and bits [31:16] zero
   * - ``trk_limit_lowered``
     - ci
     - A frame with a 2 kHz carrier residual from the NCO load on ends with a tracking correction of 31 under the reset ``TRK_LIMIT``. ``TRK_LIMIT`` is then lowered to 16 while idle and a second such frame is received with its correction held at 16. The old correction must not trip the front-end checker at ``seq_start``, and both reports and ``NCO_STATUS`` equal the model. The last tracking event of each attempt comes more than 300 cycles before ``seq_stop``
   * - ``noise_forced_acq``
     - ci
     - 200 noise-only windows of 24,000 samples with the registers of an L = 31 frame, and acquisition forced through by ``THR`` 1/256, one confirmation pass and one carrier symbol (``CFO_SYMBOLS`` 1), so that every detection candidate passes the preamble test: at least 190 windows acquire and none reports success
   * - ``agc_window_short``
     - ci
     - ``WIN_LOG2`` 8 (256 samples) with ``P`` = 1,016 and an m-sequence of L = 127 whose chips 60 to 109 are zero, so that a 256-sample window sees from 0 to 32 pulses. The front end must lengthen the window to 1,024 samples, and then each of the four frames takes at most two gain steps and gives a timestamp within 15 cm
   * - ``sfd_timeout``, ``acq_timeout``, ``false_sfd``
     - ci
     - The three error outcomes with their report state
   * - ``acq_timeout_in_test``
     - ci
     - A strong L = 31 frame 3,000 samples after the arm whose candidate the model finds 1,271 cycles after the first sample and tests until cycle 1,993, with ``ACQ_TIMEOUT`` 6, so that the timeout falls due in cycle 1,529, inside the carrier estimate. The candidate must finish its test and pass, and the frame must be received with its report equal to the model and its timestamp within 15 cm. A timeout that is not deferred ends the attempt in the acquisition timeout
   * - ``acq_timeout_test_fails``
     - ci
     - The receiver is armed in the STS of a strong L = 31 frame, 10,840 samples after its first STS pulse. The model tests a strong candidate on the STS from cycle 858 to cycle 1,615, where it fails, and with ``ACQ_TIMEOUT`` 5 the timeout falls due in cycle 1,273, inside its carrier estimate. The attempt must end in the acquisition timeout with its report equal to the model, and the sequencer checker asserts that the outcome comes in the cycle after the candidate leaves test. The case hits ``c_acq_timeout_deferred``
   * - ``ram_double_error``
     - ci
     - A double-bit error planted in both RAM sets during accumulation ends in the RAM error
   * - ``abort_states``
     - ci
     - Abort in ``SEARCH``, ``CFO``, ``ACCUM`` and ``STS``, idle within 16 cycles (polled on ``STATUS``), each report in the state of its abort. ``CFO`` is held by a forced detection (see Forced events)
   * - ``fifo_wait_abort``
     - ci
     - ``m_axis_tready`` held low with six reports queued (96 words). An attempt that ends, and later one that is aborted in ``SEARCH``, while the writer waits for room: ``IDLE`` within 16 cycles, ``STATUS`` shows the wait, an ``ABORT`` and an ``ARM`` meanwhile change nothing, and all 15 packets complete in order once ``m_axis_tready`` returns
   * - ``rearm_fifo_room``
     - ci
     - Automatic re-arm after acquisition timeouts with ``m_axis_tready`` low. The six reports that fit in the FIFO each re-arm within 64 cycles of their outcome, the seventh waits for room, and the attempt re-armed once ``m_axis_tready`` returns acquires a frame
   * - ``cir_hold``
     - ci
     - A good frame with ``CIR_HOLD`` set leaves its CIR held, the next attempt detects and ends with the CIR-held error, the held CIR reads back unchanged, and after ``RELEASE`` the next frame is acquired and read back
   * - ``rearm_errors``
     - ci
     - Automatic re-arm after an acquisition timeout, an SFD timeout, a false SFD and a RAM error, each within 64 cycles and each followed by a good frame that the re-armed attempt acquires
   * - ``false_sfd_next_frame``
     - ci
     - L = 31, S = 4 with the code -0000+0-0+++0+-000+-+++00-+0-00, a 1,024-pulse STS, ``FP_NOISE`` 0x0005007C, ``ACQ_TIMEOUT`` 40 and ``AUTO_REARM``, the AGC off, pulse peak 12 and 0.7 rms of noise per rail on one path. A frame whose SFD is followed by three more preamble symbols ends in the false SFD near sample 8,690 of its preamble, and the re-arm comes with the gap and all of its STS (samples 9,704 to 26,072) on the air. The host commits the next frame's set on word 0 of every error report. The next frame starts at sample 27,602, 1,530 samples after the last STS pulse, with its SFD at samples 33,554 to 35,538. The reports between the two may be any error codes, but the last must be the next frame's success, with its timestamp within 15 cm of its marker, every report equal to the model and every re-arm within 61 cycles of word 0 of the error report
   * - ``sfd_timeout_next_frame``
     - ci
     - The same configuration with ``SFD_CFG.TIMEOUT`` one symbol short of the pass in which the model declares the SFD of the first frame, so that the attempt ends in the SFD timeout and re-arms with its STS still on the air. ``load_next`` restores the timeout for the re-armed attempts. The next frame starts 1,500 samples after the last STS pulse and must be received as above
   * - ``arm_in_sts_next_frame``
     - ci
     - The host arms the receiver 8,000 samples after the first STS pulse of a frame of the same configuration, and the next frame starts 1,500 samples after the last STS pulse of that frame. It must be received with its timestamp within 15 cm of its marker and every report equal to the model
   * - ``sts_detect_preamble_check``
     - ci
     - The arm of ``arm_in_sts_next_frame`` with ``ACQ_CFG.CFO_SYMBOLS`` 1, so that the preamble test of a strong candidate rests on the quarter products of one symbol alone and a candidate on the STS passes it now and then. The next frame's set is committed once, before the arm. The first attempt takes a strong candidate on the STS, and its pass 5 is a level pass that enters the SFD history with ``d = -1``, so the negative rule of the preamble check must end it in the SFD timeout at the end of pass 9, within 10 coherent passes and 2 commits (the counts of the model, whose report the RTL report must equal). No attempt may declare an SFD before the next frame, which must be received with the set committed before the arm, its timestamp within 15 cm of its marker and ``STS_STATUS.STALE`` clear after it
   * - ``sts_error_payload_next_frame``
     - ci
     - A frame with a 127-octet payload at one pulse per bit under a wrong key, received with ``PLD_EN`` clear, ends in the STS quality or path mismatch error after its STS, and the re-arm comes with its payload (about 33,500 samples of pulses) on the air. The next frame, with no payload, starts 1,500 samples after the last payload pulse and must be received as above
   * - ``false_sfd_next_frame_draws``
     - ci
     - Draws 11, 15 and 21 of ``measure_next_frame_1500``, played with the steps of the measurement. Each first frame ends in the false SFD with its STS on the air, the host commits the next frame's set on word 0 of every error report, and the next frame, 1,500 samples after the last STS pulse, must be received in every draw with its timestamp within 30 cm of its marker. A search that keeps the candidates on the STS through their whole carrier estimate acquires it too late in these draws
   * - ``false_sfd_next_frame_cfo1``
     - ci
     - The same draws with ``ACQ_CFG.CFO_SYMBOLS`` 1, and the next frame's set committed only once per draw, on word 0 of the false SFD report. No attempt may end in the STS quality error, ``STS_STATUS.STALE`` must read clear 6,000 cycles after each segment, and the next frame must be received in every draw. An attempt on the STS that reaches coherent start and ends in the SFD timeout must leave the set fresh, because the next frame otherwise ends in the STS quality error with a stale set
   * - ``next_frame_after_sts_cfo1``
     - ci
     - Draws 3 and 32 of ``measure_next_frame_1500_cfo1``, played with the steps of the measurement. Attempts re-armed after the false SFD detect on the STS of the failed frame, and the next frame, 1,500 samples after the last STS pulse, must be received in both draws with its timestamp within 30 cm of its marker and every report that is not aborted equal to the model
   * - ``next_frame_after_sts_low``
     - ci
     - Draws 8, 29, 30, 31, 34, 38 and 39 of ``measure_next_frame_1500_low``, in the same way. At a pulse peak of 2.5 the STS of the failed frame gives weak candidates, which get only the negative rule of the preamble check, and the next frame must be received in every draw
   * - ``next_frame_after_decay_14000``
     - ci
     - Draw 21 of ``measure_next_frame_14000``, in the same way. An attempt re-armed after the false SFD takes a weak candidate on the decaying search sums after the STS, and the next frame, 14,000 samples after the last STS pulse, must be received
   * - ``measure_next_frame_1500``, ``measure_next_frame_8000``, ``measure_next_frame_14000``, ``measure_next_frame_1500_sfd24``, ``measure_next_frame_1500_mag5``, ``measure_next_frame_1500_cfo1``, ``measure_next_frame_1500_cfo2``, ``measure_next_frame_1500_cfo4``, ``measure_next_frame_1500_cfo15``, ``measure_next_frame_1500_low``
     - measure-recovery
     - The next frame after a false SFD, 40 draws each (see Next frame after a failed one)
   * - ``reset_traffic``
     - ci
     - Reset while a report leaves at 10% ready and in mid-attempt, an APB read completing in the first cycle after reset (setup phase in the first cycle, and setup phase in the last reset cycle), then normal attempts. The last one runs with ``ACQ_TIMEOUT`` 40, because the 1,024 cycles of the first attempts end before the carrier estimate of its frame
   * - ``sync_pulse``
     - ci
     - A time base sync during an attempt sets the sync flag and clears the timestamp valid flag, and the next attempt's arm time is found after the load
   * - ``registers``
     - ci
     - Read-back with byte strobes, a write with no strobe, ``pslverr`` on unlisted, read-only and window addresses
   * - ``reg_map``
     - ci
     - Every register of the register table of the interface specification, taken from the table itself. Each register reads its reset value first. Every read/write field gets five writes with random data and byte strobes (one with no strobe and one with all) at random ``paddr[1:0]``, each read back with the unlisted bits zero. Every read-only register refuses three writes with ``pslverr`` and keeps its value. ``STS_COMMIT`` and the ``CTRL`` commands are written with and without their strobe, ``ARM`` together with ``ABORT`` is ignored, and ones written to ``IRQ_STATUS`` leave it clear. Every unlisted address of 0x000 to 0x0FF, addresses in 0x100 to 0xFFF and 0x1800 to 0x1FFF, and window writes get ``pslverr``. Preamble taps at or above ``P`` read zero, and at the end every register holds its reset value again
   * - ``reg_irq``
     - ci
     - ``IRQ_STATUS`` after an acquisition timeout, write-one-to-clear with all, some and no strobes, ``irq`` equal to ``IRQ_STATUS & IRQ_ENABLE`` in the cycle after every write, ``SYNC`` set by a time base load and by a load in the cycle of its clear or later (one cycle before the clear clears it), ``GAIN_STEP`` and ``RAM_CORR`` set by a frame with gain steps and a corrected RAM word, ``CNT_REPORTS``, ``CNT_GAIN_STEP`` and ``CNT_RAM_CORR`` against the reports
   * - ``reg_irq_edges``
     - ci
     - ``IRQ_STATUS.REPORT`` cleared by writes placed in the cycles around the last word of an acquisition timeout report (``E+17``): a clear in ``E+16`` or ``E+17`` leaves the bit set, one in ``E+18`` clears it. ``CNT_REPORTS`` read in ``E+17`` holds the old count and in ``E+18`` the new one
   * - ``win_busy``
     - ci
     - Reads of both windows get ``pslverr`` with zero data in ``SEARCH``, ``CFO``, ``ACCUM`` and ``STS``, with ``CFO`` held by a forced detection (see Forced events). After the frame both windows read back in random order with random ``paddr[1:0]`` equal the model, and 16 reads of taps at or above ``P`` return zero. A single-bit RAM error planted in a tap reads back corrected, and a double-bit error gives ``pslverr`` and zero data on both words of its tap
   * - ``win_traffic``
     - ci
     - Eight frames of L = 31 and 63 with random host traffic in every attempt, drawn from the case seed: reads of random registers and of random words of both windows (served or ``pslverr`` by state), strobed writes to ``IRQ_ENABLE``, random gaps, and an abort in about a third of the attempts but never the last. Every report that is not aborted equals the model, and both windows equal it after the last frame
   * - ``win_meets_fpt_read``
     - ci
     - A frame is received and its CIR read back, then played again 24 times, each aborted in ``STS`` one cycle later than the one before while the first-path unit reads the CIR after the two test passes, with a preamble window read launched in the ``REPORT`` cycle right after the abort. In six of the 24 that cycle is one in which a first-path read starts. The accumulator serves the first-path read first, and every window read completes within 16 wait states with the model's CIR, because each replay commits the same CIR before its first-path run. A last attempt is received bit-exact with both windows read back
   * - ``hold_readout``
     - ci
     - ``CIR_HOLD`` with automatic re-arm. A preamble quality error (``FP_QUALITY`` raised for that attempt) holds its CIR and re-arms. The host reads the held CIR in random order with 8 idle cycles between reads (about 7,500 cycles) while the next frame arrives, and every detection of that frame ends in the CIR-held error and re-arms. Reads of the STS window are served during that search too. The held CIR equals the model throughout, and after ``RELEASE`` the re-armed attempt receives the next frame, whose CIR is held in turn. An abort in ``HOLD`` gives no report and keeps the CIR. Every re-arm is at most 61 cycles after word 0 of its error report (14 to 19 measured, the longer ones delayed by a window read in flight)
   * - ``rearm_quality``
     - ci
     - Automatic re-arm after the preamble quality and STS quality errors (``FP_QUALITY`` and ``STS_LIMITS`` raised for the error attempt and restored during it) and after the path mismatch of an early preamble copy 3 m ahead, each followed after a short gap by a frame that the re-armed attempt receives, bit-exact with the model, windows read back. Re-arm 14 cycles after word 0 of each error report
   * - ``rearm_timing``
     - ci
     - ``STATUS`` reads launched in a chosen cycle around the outcome ``E`` of an acquisition timeout (``E`` is the arm cycle plus 257 with ``TIMEOUT`` 1): ``SEARCH`` in ``E-1`` and ``E``, ``REPORT`` in ``E+1``, ``IDLE`` with ``BUSY`` and ``WRITER_BUSY`` in ``E+2``, ``E+3`` and ``E+16``, and ``LAST_CODE`` with ``BUSY`` clear in ``E+18``. With ``AUTO_REARM`` the state is ``IDLE`` in ``E+18`` and ``SEARCH`` from ``E+19``, and the re-arm measures 18 cycles after the outcome
   * - ``abort_edges``
     - ci
     - Aborts placed to the cycle around an acquisition timeout with automatic re-arm: in ``SEARCH`` one cycle before the outcome and in the outcome cycle (``ABORTED`` wins), in ``REPORT`` and twice in ``IDLE`` while the writer sends (the timeout report stands and no re-arm follows), in a re-armed attempt, and ``ARM`` with ``ABORT`` in one write. Idle within 2 to 4 cycles, ``CNT_REPORTS`` counts the nine reports
   * - ``reset_states``
     - ci
     - Reset alone in ``CFO`` (held by a forced detection, see Forced events), ``STS``, ``HOLD``, with the writer waiting for room and six reports queued, in ``REPORT`` and while the writer sends (placed to the cycle from an abort), and during a preamble and an STS window read held across the reset, which complete 4 to 5 cycles after it. ``CTRL``, ``STATUS``, ``IRQ_STATUS``, ``STS_STATUS`` and the counters read their reset values afterwards. An APB read and an ``ARM`` complete in the first cycle after reset with noise on the ADC pins throughout, and the arm time of that attempt is the first-sample cycle. The next frame equals the model with both windows read back
   * - ``reset_report``
     - ci
     - A reset that falls at the end of the ``REPORT`` cycle of an abort, before the writer writes word 0: no packet leaves, ``CTRL``, ``STATUS``, ``IRQ_STATUS`` and ``CNT_REPORTS`` read their reset values, and the next frame is received bit-exact with both windows read back
   * - ``abort_payload``
     - ci
     - A frame with a 127-octet payload aborted in ``PAYLOAD``: idle within 16 cycles, an aborted report with state ``PAYLOAD``, 16 words, no octets and a zero length octet. A second one reset in ``PAYLOAD`` while its decoder runs, an APB read in the first cycle after reset, and every register at its reset value after it, ``PLD_STATUS`` included. A 40-octet payload frame after the reset is received with its octets equal to the model, and ``PLD_STATUS`` shows its length
   * - ``bp_payload_queue``
     - ci
     - ``m_axis_tready`` held low with a 127-octet payload packet (48 words) queued. The three acquisition timeouts that follow re-arm within 64 cycles of their outcome, the fourth waits for room with ``FIFO_WAIT``, and once ``m_axis_tready`` returns in random runs every packet completes and the re-armed attempt receives the next frame. Then two payload packets fill the FIFO (96 words) and a timeout waits with ``STATUS.FIFO_WAIT`` and ``IRQ_STATUS.FIFO_WAIT``. With ``m_axis_tready`` high again, the re-arm comes exactly 33 cycles after word 0 of the first queued packet leaves, 17 cycles after the first cycle with room for 16 words
   * - ``sts_clean``
     - ci
     - Two frames with a 1,024-pulse STS (L = 31) and one with 2,048 pulses (L = 63), random keys and counters, random strobes: STS CIR and preamble CIR read back, timestamp within 10 cm
   * - ``sts_wrong_key``
     - ci
     - Two frames sent under a key other than the programmed one end in the STS quality or the path mismatch error, STS CIR read back
   * - ``sts_counter_off_by_one``
     - ci
     - Frames sent under the programmed counter plus one and minus one end in the STS quality or the path mismatch error, STS CIR read back
   * - ``sts_early_copy``
     - ci
     - The preamble and SFD once more, 3 m ahead at the level of the first path, end in the path mismatch or the STS quality error, STS CIR read back
   * - ``sts_ppm_4096``
     - ci
     - A 4,096-pulse STS at +40 and -40 ppm with sample drift and the STS tracking events, STS CIR and preamble CIR read back, timestamp within 30 cm
   * - ``sts_key_fresh``
     - ci
     - ``STS_STATUS`` through five attempts with commits written by the case: a commit is used up at the SFD, an acquisition timeout leaves it and the STS window unchanged, and a commit during search outlives its attempt while that attempt's own copy reads as stale. The STS window is read back after every good frame and after the timeout
   * - ``sts_drift_timestamp``
     - ci
     - Single-path frames with a 4,096-pulse STS at -40, -25, +25 and +40 ppm and noise of 0.1 rms: the STS timestamp within 3 cm and the preamble timestamp within 5 cm of the truth, which needs the drift inside the STS corrected (without the correction the STS timestamps lie up to 6 cm off), reports and STS CIR equal to the model
   * - ``sts_mid_slip``
     - ci
     - Single-path frames with a 4,096-pulse STS at +20, -20, +20.5 and -20.5 ppm, where an early or a late slip falls between the middle-pulse request and the middle pulse, so the front end must move its capture sample by one. Every report equals the model. With the capture left at the requested sample, word 14 differs from the model by 10 to 11 units in each frame
   * - ``sts_abort_window``
     - ci
     - An abort 2,000 cycles into the STS window: idle within 16 cycles, ``STS_STATUS.DONE`` clear, and the next frame's STS CIR, cleared at its SFD, equals the model
   * - ``sts_amp_zero_chips_10``
     - ci
     - Two clean frames of an L = 31 code with 13 zero chips, 8 of them written as 10 in the first frame and all 13 in the second, with ``AMP_MIN`` at 1.2. The amplitude ratio of one pulse is 1.01 with ``Z`` = 18, so both end in the STS quality error, with every report equal to the model. Counting the chips written as 10 in ``Z`` would give 1.46 and 1.74 and a success
   * - ``sts_key_stale``
     - ci
     - A second attempt with no new commit ends in the STS quality error, and ``STS_STATUS.STALE`` is set
   * - ``sts_key_sfd_timeout``
     - ci
     - The host writes the next frame's key and counter and ``STS_COMMIT``, and an attempt on noise alone with acquisition forced through (``ACQ_THRESH`` 1, one confirmation pass, one carrier symbol) reaches coherent start and ends in the SFD timeout in ``ACCUM``. ``STS_STATUS.FRESH`` must still be set after it, and the next frame, armed with no new commit, must be received with ``STALE`` and ``FRESH`` clear after it, its report and STS window equal to the model. A set spent at coherent start instead of at the SFD ends that frame in the STS quality error
   * - ``rearm_key_commit``
     - ci
     - Automatic re-arm with the next key and counter committed during the re-armed search. A wrong-key frame uses up its commit and re-arms, and ``STS_STATUS`` shows ``STALE`` set and ``FRESH`` clear. The host writes the next key, counter and ``STS_COMMIT`` during the re-armed search, which sets ``FRESH`` while ``STALE`` stays set. The frame that arrives in that attempt ends in the STS quality error, ``FRESH`` outlives it, and the attempt re-armed after it starts with ``STALE`` clear, receives the next frame and clears ``FRESH``. Every report equals the model, both windows are read back, and both re-arms come 14 cycles after word 0 of the error report
   * - ``sts_window_edge_s16``
     - ci
     - Three S = 16 frames whose first path lies 128, 127.5 and 126 samples before the strongest path, with ``BACK`` raised to 200. The STS first path falls on tap 0 or 1, the first positions of the STS window, and its interpolation takes tap 255 as the tap before it. Both CIRs and every report equal the model, and the timestamps lie within 15 cm of the truth
   * - ``fp_window_edges``
     - ci
     - Frames with ``P`` = 512, a random ternary code of L = 64 with S = 4 and of L = 16 with S = 16, whose first path lies 127.5 to 129 samples before the strongest path. The acquisition puts the strongest path on tap ``P/4`` = 128, so the preamble first path lies within one tap of the wrap of the preamble CIR and the STS first path within one tap of the wrap of the STS window, with ``BACK`` at 200 and the noise window 64 to 96 taps after the peak. Both CIRs and every report equal the model
   * - ``sfd_last_symbol``
     - ci
     - Two frames of L = 31, S = 4 and one of S = 16, each played twice. ``run_case.py`` first runs the model on the frame with a timeout of 4,095 to find the pass ``J`` that declares the SFD. With ``SFD_CFG.TIMEOUT`` = ``J`` the frame is received, and with ``J - 1`` it ends in the SFD timeout, both bit-exact with the model
   * - ``err_ram_double``
     - ci
     - A double-bit error planted in both RAM sets of tap 300 half a pass before coherent pass 4 reads it, and one in tap 517 half a pass before the test pass reads it. The case finds the coherent origin and the SFD pass from the model before the run (``flip_at:SEG:PASS:TAP`` in its steps), and the testbench plants the word with ``inject_at`` in the cycle whose pins carry that sample and tells the model with ``trn_model_ram_flip``. Both end in the RAM error, in ``ACCUM`` and in ``STS``, bit-exact with the model, and the next frame is received with its CIR read back. The half pass keeps the planting far from the read, whatever the latency of the pipeline
   * - ``ram_double_ports``
     - ci
     - A double-bit word planted in both RAM sets of tap 40 during a search in noise ends in the RAM error in ``SEARCH``, and one planted half a pass after the second test pass has read the tap (``flip_at:SEG:sfd+2:TAP``) is met first by a first-path read and ends in the RAM error in ``STS`` with the first-path fields zero. Both are checked for their code, state and zero fields only, because the model sees neither read. A last frame is received bit-exact with both windows read back
   * - ``err_meet_units``
     - ci
     - Unit errors forced into the sequencer in one cycle (see Forced events): an SFD timeout with an STS quality error and a RAM error with a preamble quality error in ``ACCUM``, a false SFD with a path mismatch, ``pac_done``, ``fpt_done`` and ``sts_done`` in ``STS``, and the unlisted codes 0 of ``fpt_error`` and 15 of ``pac_error``. Each ends in the code of the smaller priority number, in the state of the forced cycle, with the first-path fields zero. A last frame is then received bit-exact with the model
   * - ``err_meet_abort``
     - ci
     - An abort meets a forced RAM error in ``ACCUM``, and an STS quality error with ``fpt_done`` and ``sts_done`` in ``STS``. Both end aborted, idle within 16 cycles, and the next frame is received
   * - ``err_meet_timeout``
     - ci
     - With ``ACQ_TIMEOUT`` 4 the timeout falls in cycle ``A + 1025`` after the arm write in cycle ``A``. An abort in that cycle ends aborted in ``SEARCH``, one a cycle later finds the timeout report already made, a detection forced a cycle earlier moves to ``CFO``, one forced in the timeout cycle loses, and one forced in that cycle with the CIR held ends in the CIR-held error. The timeout reports equal the model
   * - ``err_meet_search``
     - ci
     - In the timeout cycle ``A + 1025`` a forced RAM error wins, and a forced SFD timeout or path mismatch loses against the timeout. While the CIR is held, a forced detection meets a RAM error, which wins, and a false SFD or a preamble quality error, which lose against the CIR-held error. A good frame before and after is received bit-exact with the model
   * - ``dual_phase``
     - dual
     - Two chains on one signal (see Two-chain testbench). Four frames at 18 to 40 ppm, one with three paths and one with a 4,096-pulse STS, chain 1 armed 450 to 700 cycles after chain 0 and turned by the channel phase. The NCO loads must lie at least one symbol apart, every report must equal the model, and the STS first-path tap phases corrected by report word 14 must differ by the channel phase within 2 degrees
   * - ``dual_phase_agc``
     - dual
     - The frames of ``dual_phase`` at levels of 4 to 20 with the AGC on in both chains, and a +6 dB level step in the preamble of the third frame on chain 0 alone. Each chain's gain code must equal the model's in every cycle, every report must equal the model, and the corrected tap phases must differ by the channel phase within 2 degrees
   * - ``pld_lengths``
     - ci
     - Payloads of 0, 1, 126 and 127 data octets at 2 pulses per bit, random strobes, every report and payload word equal to the model and the payload equal to the octets sent
   * - ``pld_bursts``
     - ci
     - A 16-octet payload at 1, 2, 4, 8 and 16 pulses per bit, and 30 octets at 4 pulses per bit after a preamble with S = 16
   * - ``pld_length_invalid``
     - ci
     - Length octets of 128 and 255 end in the length error with the length octet in word 15 and no payload words
   * - ``pld_crc_error``
     - ci
     - A CRC sent with its lowest bit inverted (10 octets) and with its highest bit inverted (127 octets at 1 pulse per bit) ends in the CRC error
   * - ``pld_noisy_multipath``
     - ci
     - Five payload frames through three-path channels in noise with the AGC on and carrier offsets in +-20 ppm, at levels where the soft values spread over their range, 1 to 16 pulses per bit. The two weakest frames may end in the length or CRC error, and every outcome must equal the model
   * - ``pld_soft_shift``
     - ci
     - The frames of ``pld_noisy_multipath`` at levels of 2.5 and 3.0 with ``PLD_CFG`` at ``SOFT_SHIFT`` 5 and ``TRK_EN`` clear, so that the soft values are coarser and no payload tracking event is sent. Three of the five frames end in the CRC error, as in the model
   * - ``pld_cfg_extremes``
     - ci
     - ``PLD_CFG`` written between attempts on noisy multipath frames: ``SOFT_SHIFT`` 0 with payload tracking, 7 with tracking and 15 without, so that the soft values saturate or carry only their sign. ``PLD_STATUS.SHIFT`` and every report equal the model, whatever the outcome
   * - ``pld_enable_mismatch``
     - ci
     - A payload frame under a wrong key ends in ``PAYLOAD`` with the STS quality or path mismatch error and no payload words, a frame with no payload received with ``PLD_EN`` set decodes the empty pins into a length or CRC error, a payload frame received with ``PLD_EN`` clear succeeds after the STS with no payload fields, and a payload frame after them is received
   * - ``pld_random``
     - ci
     - Twelve payload frames whose lengths, burst lengths, codes, preamble and STS lengths, multipath, levels and carrier offsets within +-40 ppm the runner draws from the case seed, with the AGC on and random strobes at 60% ready
   * - ``pld_fast_ppm``
     - ci
     - 127 octets at 1 pulse per bit, the fastest steps (10 cycles apart at the closest), at +39, -39, +40 and -40 ppm through two-path channels with the AGC on. At these offsets a slip comes about every 25,000 samples, and the payload spans about 33,500
   * - ``pld_ppm_r7``
     - ci
     - A 4,096-pulse STS and a 127-octet payload at 16 pulses per bit at +40 and -40 ppm with sample drift, STS tracking on and the payload tracking events at their reset setting: both frames succeed with every octet right and the timestamp within 30 cm
   * - ``pld_long_preamble_ppm``
     - ci
     - A 20-octet payload at 4 pulses per bit after a 1,024-symbol preamble at +40 and -40 ppm, so that several drift slips fall during the preamble and the newest one before the SFD lies before the SFD pass. Every report, payload word and payload tracking event equals the model
   * - ``pld_error_rearm``
     - ci
     - Automatic re-arm after a CRC error and after a length error, each within 64 cycles of the error report and followed by a payload frame that the re-armed attempt receives
   * - ``pld_back_to_back``
     - ci
     - Three payload frames (127, 45 and 0 octets at 1, 4 and 2 pulses per bit), each armed as soon as ``STATUS.BUSY`` clears while the packet before still leaves at 30% ready, so every attempt starts with the previous payload in the output FIFO
   * - ``measure_sts_clean``, ``measure_sts_wrong_key``, ``measure_sts_early_copy``, ``measure_sts_ppm_4096``
     - measure
     - Sequence integrity over 200 frames each, below
   * - ``measure_pld_r7``
     - measure
     - Review R7 over 20 frames: a 4,096-pulse STS and a 127-octet payload at 16 pulses per bit through four-path channels, with the AGC on and carrier offsets of 36 to 40 ppm of either sign. At least 99% of the frames must be received with every octet right, as clean frames must pass the STS check, and every report equals the model
   * - ``measure_acq``
     - measure
     - Detection over 200 frames and false acquisition over 200 noise windows for the RTL and the model, and the ideal detector on the same frames and windows, below
   * - ``measure_timing``
     - measure
     - First-path error over 200 frames, below
   * - ``measure_cfo``
     - measure-cfo
     - Carrier estimate over 200 frames at 36 to 40 ppm of either sign with the matching drift, at the operating point of ``measure_timing``. For every frame it prints the estimate of report word 3 less the true offset, and it counts the frames whose residual lies outside the pull-in range of the tracking loop (plus or minus 20 kHz, see the front end specification) or that are not acquired, against at most 1%, the share of frames that the pull-in range itself allows to fail. Every report equals the model, so the estimate of the block is checked bit for bit as well

The re-arm time is measured from the first cycle in which word 0 of the error report is valid on the stream to the re-arm cycle (first sample minus ``TRN_ARM_LAT``), because the outcome cycle itself is not visible at the ports. With the output FIFO empty, word 0 is written in ``E+2`` and valid in ``E+3``, so the cases that measure this way hold ``m_axis_tready`` high and check at most 61 cycles, which bounds the re-arm at 64 cycles after the outcome. The acquisition timeout is the exception, because its outcome cycle follows from the arm cycle (arm cycle plus ``1 + 256*TIMEOUT``), so with ``m_axis_tready`` low the re-arm after a timeout is measured from that outcome cycle. The abort time is measured from the abort write to the first ``STATUS`` read that shows ``IDLE`` or ``HOLD``, so it has a resolution of two cycles.

Forced events
~~~~~~~~~~~~~

Errors of two units rarely meet in one cycle on their own, so the ``err_meet_*`` cases force them. The command ``force_now MASK PAC FPT`` of the testbench script forces the events of ``MASK`` at the sequencer inputs for exactly one cycle, three cycles after the command: ``pac_error`` with code ``PAC`` (1), ``fpt_error`` with code ``FPT`` (2), ``acq_detect`` (4), ``fpt_done`` (8), ``sts_done`` (16) and ``pac_done`` (32). ``force_at OFFSET MASK PAC FPT`` does the same in the cycle ``OFFSET`` after the access phase of the last arm write and returns at once, ``abort_at OFFSET`` writes ``ABORT`` with its access phase in that cycle, and ``abort_force MASK PAC FPT`` writes ``ABORT`` in a cycle where the forced events meet it. Each command logs the cycle it hit and fails when it missed it. The units behind the forced ports never see the events. Because ``CFO`` lasts exactly one cycle, the cases that act in ``CFO`` force ``acq_detect`` in ``SEARCH``. The sequencer then stays in ``CFO`` until the real ``acq_cfo_done``, and the real ``acq_detect`` in ``CFO`` is ignored, so with the acquisition timeout off the outcome of the attempt and its report do not change and are still compared with the model.

The model has no such inputs, so an attempt whose outcome a forced event decides is not compared with it. Its outcome code and state are checked against the priority table of the sequencer specification, and every first-path and STS field (words 4 to 15 apart from the peak tap and symbols, and the two timestamp valid bits) must read zero, except the peak-to-noise ratio of a preamble quality error. An attempt whose outcome the forcing does not change, such as a detection that loses against the acquisition timeout, is still compared bit for bit.

Two-chain testbench
~~~~~~~~~~~~~~~~~~~

``trn_tb_dual`` (``dv/tb/trn_tb_dual.sv``) holds two ``trn_rx`` that share the clock, reset, time base and APB address and data lines, with a ``psel`` and a stream sink each. Each chain plays its own stimulus file through an RF stage and ADC of its own, modelled as in the top-level testbench, so that a gain code that appears on a chain's ``rf_gain`` in cycle ``c`` applies to that chain's samples from cycle ``c + SETTLE`` on. The bench logs every new gain code of each chain with its cycle. ``dv/tb/run_dual.py`` generates the frame once, gives chain 0 the signal with its noise and chain 1 the same noise-free signal turned by ``phase_deg`` with noise of its own, which is what two antennas of one chip see from a far source. It arms chain 0 before the frame and chain 1 ``arm_gap_cycles`` later, inside the preamble, so that the two detect on different passes. After the run it rebuilds each chain's pins from the stimulus and the logged gain codes, replays them through the reference model from that chain's first-sample cycle, and compares the model's gain code with the chain's in every cycle and every report word, and it reads the model's NCO load sample of each chain to show that the loads lie at least one symbol apart.

The STS first-path tap phase of a chain (words 12 and 13) plus ``2*pi*w14/2^16``, the NCO phase at the middle STS pulse, gives the carrier phase of the first path at that pulse in the frame of the input. The difference of the two chains must equal the channel phase within 2 degrees. The tolerance covers the thermal noise of the two taps (about 0.1 degree at the levels of the case, from about 15 ADC steps of noise on a tap of about 10,000), the 6-bit rounding of two differently turned inputs, and the residual carrier of each chain over the STS. Each chain tracks its own carrier, and the tap holds the phase averaged over the STS rather than the phase at its middle, so a residual that changes during the STS leaves a different small offset in each chain. Two degrees is still small against the phase that angle of arrival needs, about 0.6 degree of angle for antennas half a wavelength apart. The uncorrected difference is printed beside it for comparison. You run it with ``make -f dv/tb/Makefile dual``, and ``make test`` runs it as a suite of its own.

``dual_phase`` runs with the AGC off, so the gain stays at code 16, and ``dual_phase_agc`` runs the same frames with the AGC on in both chains.

Not covered yet:

- A counter off by one over 200 frames. ``sts_counter_off_by_one`` checks single frames, and ``make measure-sts`` measures a wrong key and an early copy over 200 frames each.

Cover points
------------

The cover points of the test plan are SVA cover properties in checkers of their own, ``trn_seq_cover``, ``trn_acq_cover``, ``trn_pac_cover``, ``trn_fpt_cover``, ``trn_sts_cover`` and ``trn_pld_cover`` in ``dv/checkers``, each bound to its unit like the assertion checkers. They look at the unit ports and at the sequencer state, outcome and writer signals that ``trn_seq_checker`` also takes, and at nothing else inside a unit. There are two exceptions, because what they cover shows at no port. ``c_near_left_alone`` is held by the assertion checker ``trn_acq_checker``, since only the candidate request inside the unit marks a crossing that is left alone. The preamble check points of ``trn_pac_cover`` take the two flags with which the SFD detector ends an attempt by either rule, and the pass results that it is fed. The top-level testbench is built with ``--coverage-user``, so every case writes the counts of its run to ``coverage.dat`` in its folder under ``build/tb/cases``.

You check them with ``make cover-points`` (``dv/tb/cover_points.py``) after the ``ci`` set has run, for example after ``make test`` or ``make -f dv/tb/Makefile ci``. The script does not run any case. It takes the point names from the table below, reads the data of every case of the ``ci`` set, and prints each point with its count and the first cases that hit it. It fails when a point has no hit, when a point is missing from the data or held by two checkers, and when a case of the set has no data or data older than the testbench.

The points are defined as follows where the table is too short:

- A reset falls together with a rising clock edge, so the state of a reset point is the state of the last cycle before reset. ``HOLD`` is ``IDLE`` with the CIR held, as ``STATUS.STATE`` shows it, for the abort and reset points alike.
- A first path counts only in an attempt whose STS check passed (``fpt_done``), because a first path on noise can land anywhere. Within one tap of the wrap means ``fpt_fp`` below 64 or at least ``64*(P-1)``, and ``fpt_sts_fp`` below 64 or at least 16,320.
- The receiver cannot tell a frame sent under another counter. The runner therefore passes the counter offset of the frame of attempt ``N`` as the plusarg ``+counter_offset_N``, for the cases that have no steps of their own.
- The windows are served only outside the running states, and the first-path unit reads from ``pac_done`` on and lowers its request in the cycle after ``seq_stop``. The one cycle in which a served window read can be launched while a first-path read starts is therefore the ``REPORT`` cycle of an attempt that ends during the first-path run. The accumulator then takes the first-path request, and the window request, raised in the next cycle, is served after it.
- The accumulator sends the AGC freeze for the SFD pass at the latest, so the gain step points cover ``SEARCH``, ``CFO`` and ``ACCUM``, the last before and after the first commit. A read by the payload unit has no point, because the accumulator does not report its uncorrectable-word flag.

In the last run of the ``ci`` set, on the RTL and model with the negative and commit rules of the preamble check, 115 of its 116 cases passed in 263 s two at a time (``TRN_TB_JOBS=2``, with ``COVERAGE=0``), and ``sts_detect_preamble_check`` is listed in ``dv/known_failures.txt``. ``make cover-points`` then found all 68 points hit, with the cases in the table below. ``c_gain_step_cfo`` needs ``gain_step_cfo_forced``, because no gain step can fall in a ``CFO`` state of one cycle. The points need no run of their own, but they need the testbench built with ``--coverage-user``. Measured with valgrind's callgrind on ``reset_report``, that build executes 11% more instructions than one without the option: 5% for the cover properties that the assertion checkers already held, and 5% for the cover checkers above.

``trn_acq_checker`` holds three more cover points, which are not plan points because no case of the ``ci`` set reaches them: ``c_far_at_detect`` (a far crossing confirmed in the cycle of ``acq_detect``), ``c_replace_at_decide`` (a far crossing that replaces the candidate under test in the cycle in which its preamble test decides) and ``c_clear_drops_request`` (a confirmed crossing whose candidate is dropped by ``seq_start`` or ``seq_stop``). Each needs a crossing placed to the cycle, which only the matched filter testbench does, in ``unit_mf_detect_cycle`` and ``unit_mf_stale_restart`` (see Matched filter). That testbench is built without ``--coverage-user``. A build of it with the option, run on seeds 1 to 3, counted 2 hits of ``c_far_at_detect`` and of ``c_replace_at_decide`` and 2 or 3 of ``c_clear_drops_request`` per seed.

.. list-table::
   :header-rows: 1

   * - Point
     - Checker
     - Hit when
     - Cases of the ``ci`` set that hit it
   * - ``c_outcome_ok``
     - ``trn_seq_cover``
     - Outcome ``TRN_OK``
     - ``abort_payload``, ``acq_agc_extend_bound``, ``acq_agc_extend_late``, ``acq_agc_own_range_bound`` and 88 more
   * - ``c_outcome_acq_timeout``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_ACQ_TIMEOUT``
     - ``abort_edges``, ``acq_agc_steps_noise``, ``acq_quiet_noise_l127``, ``acq_quiet_noise_l31`` and 16 more
   * - ``c_outcome_sfd_timeout``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_SFD_TIMEOUT``
     - ``acq_weak_candidate``, ``carrier_residual_sweep``, ``err_meet_units``, ``false_sfd_next_frame_cfo1`` and 7 more
   * - ``c_outcome_false_sfd``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_FALSE_SFD``
     - ``err_meet_units``, ``false_sfd``, ``false_sfd_next_frame``, ``false_sfd_next_frame_cfo1`` and 4 more
   * - ``c_outcome_ram``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_RAM``
     - ``err_meet_search``, ``err_meet_units``, ``err_ram_double``, ``ram_double_error`` and 2 more
   * - ``c_outcome_sts_quality``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_STS_QUALITY``
     - ``pld_enable_mismatch``, ``rearm_key_commit``, ``rearm_quality``, ``sts_amp_zero_chips_10`` and 6 more
   * - ``c_outcome_path_mismatch``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_PATH_MISMATCH``
     - ``rearm_quality``
   * - ``c_outcome_length``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_LENGTH``
     - ``pld_error_rearm``, ``pld_length_invalid``, ``pld_noisy_multipath``
   * - ``c_outcome_crc``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_CRC``
     - ``pld_cfg_extremes``, ``pld_crc_error``, ``pld_enable_mismatch``, ``pld_error_rearm`` and 1 more
   * - ``c_outcome_cir_held``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_CIR_HELD``
     - ``cir_hold``, ``err_meet_search``, ``err_meet_timeout``, ``hold_readout``
   * - ``c_outcome_aborted``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_ABORTED``
     - ``abort_edges``, ``abort_payload``, ``abort_states``, ``err_meet_abort`` and 8 more
   * - ``c_outcome_pre_quality``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_PRE_QUALITY``
     - ``acq_weak_candidate``, ``err_meet_units``, ``hold_readout``, ``noise_forced_acq`` and 1 more
   * - ``c_outcome_two_units``
     - ``trn_seq_cover``
     - Errors of two units in the outcome cycle
     - ``err_meet_units``
   * - ``c_outcome_abort_meets_unit``
     - ``trn_seq_cover``
     - An abort and a unit error in the outcome cycle
     - ``err_meet_abort``
   * - ``c_abort_idle``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``IDLE``
     - ``abort_edges``, ``false_sfd_next_frame_cfo1``, ``false_sfd_next_frame_draws``, ``fifo_wait_abort`` and 1 more
   * - ``c_abort_search``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``SEARCH``
     - ``abort_edges``, ``abort_states``, ``err_meet_timeout``, ``fifo_wait_abort`` and 4 more
   * - ``c_abort_cfo``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``CFO``
     - ``abort_states``, ``err_meet_timeout``
   * - ``c_abort_accum``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``ACCUM``
     - ``abort_states``, ``err_meet_abort``
   * - ``c_abort_sts``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``STS``
     - ``abort_states``, ``err_meet_abort``, ``sts_abort_window``, ``win_meets_fpt_read``
   * - ``c_abort_payload``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``PAYLOAD``
     - ``abort_payload``
   * - ``c_abort_report``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``REPORT``
     - ``abort_edges``, ``err_meet_timeout``
   * - ``c_abort_hold``
     - ``trn_seq_cover``
     - ``CTRL.ABORT`` written in ``HOLD``
     - ``hold_readout``
   * - ``c_reset_idle``
     - ``trn_seq_cover``
     - Reset after a cycle in ``IDLE``
     - ``reset_states``, ``reset_traffic``
   * - ``c_reset_search``
     - ``trn_seq_cover``
     - Reset after a cycle in ``SEARCH``
     - ``reset_states``
   * - ``c_reset_cfo``
     - ``trn_seq_cover``
     - Reset after a cycle in ``CFO``
     - ``reset_states``
   * - ``c_reset_accum``
     - ``trn_seq_cover``
     - Reset after a cycle in ``ACCUM``
     - ``reset_traffic``
   * - ``c_reset_sts``
     - ``trn_seq_cover``
     - Reset after a cycle in ``STS``
     - ``reset_states``
   * - ``c_reset_payload``
     - ``trn_seq_cover``
     - Reset after a cycle in ``PAYLOAD``
     - ``abort_payload``
   * - ``c_reset_report``
     - ``trn_seq_cover``
     - Reset after a cycle in ``REPORT``
     - ``reset_report``
   * - ``c_reset_hold``
     - ``trn_seq_cover``
     - Reset after a cycle in ``HOLD``
     - ``reset_states``
   * - ``c_gain_step_search``
     - ``trn_seq_cover``
     - ``fe_gain_step`` in ``SEARCH``
     - ``acq_agc_extend_bound``, ``acq_agc_extend_late``, ``acq_agc_own_range_bound``, ``acq_agc_steps_noise`` and 17 more
   * - ``c_gain_step_cfo``
     - ``trn_seq_cover``
     - ``fe_gain_step`` in ``CFO``
     - ``gain_step_cfo_forced``
   * - ``c_gain_step_accum_empty``
     - ``trn_seq_cover``
     - ``fe_gain_step`` in ``ACCUM`` before the first commit
     - ``gain_step_refill``, ``pld_cfg_extremes``, ``pld_fast_ppm``, ``pld_noisy_multipath`` and 2 more
   * - ``c_gain_step_accum_committed``
     - ``trn_seq_cover``
     - ``fe_gain_step`` in ``ACCUM`` after a commit
     - ``agc_window_short``, ``clean_l127_s4_agc``, ``first_pass_gain_step``, ``gain_step_cfo_forced`` and 14 more
   * - ``c_acq_timeout_deferred``
     - ``trn_seq_cover``
     - Outcome ``TRN_ERR_ACQ_TIMEOUT`` of a timeout that fell due while a candidate was under test, taken when its test failed
     - ``acq_timeout_test_fails``
   * - ``c_sts_key_kept``
     - ``trn_seq_cover``
     - An outcome in ``ACCUM`` of an attempt that started with a fresh STS set and has neither raised ``sts_key_used`` nor seen ``pac_sfd``
     - ``abort_states``, ``acq_weak_candidate``, ``carrier_residual_sweep``, ``err_meet_abort`` and 10 more
   * - ``c_fifo_full_report_due``
     - ``trn_seq_cover``
     - The writer waits for room with 96 words in the FIFO
     - ``bp_payload_queue``, ``fifo_wait_abort``, ``rearm_fifo_room``, ``reset_states``
   * - ``c_hold_detect``
     - ``trn_seq_cover``
     - A detection in ``SEARCH`` while the CIR is held
     - ``cir_hold``, ``err_meet_search``, ``err_meet_timeout``, ``hold_readout``
   * - ``c_sfd_last_pass``
     - ``trn_pac_cover``
     - SFD declared in pass ``SFD_CFG.TIMEOUT``, the last one allowed
     - ``sfd_last_symbol``
   * - ``c_sfd_negative_strong``
     - ``trn_pac_cover``
     - ``TRN_ERR_SFD_TIMEOUT`` of a strong detection given by the negative rule of the preamble check (accumulator specification, SFD detection)
     - ``carrier_residual_sweep``, ``false_sfd_next_frame_cfo1``, ``noise_forced_acq``, ``sts_detect_preamble_check``
   * - ``c_sfd_commit_rule``
     - ``trn_pac_cover``
     - ``TRN_ERR_SFD_TIMEOUT`` given by the commit rule of the preamble check
     - ``carrier_residual_sweep``, ``false_sfd_next_frame_cfo1``, ``noise_forced_acq``
   * - ``c_sfd_commit_erased``
     - ``trn_pac_cover``
     - A strong detection reaches its ``2 * N_sfd``-th counted pass after at least one erased pass, which the commit rule does not count
     - ``gain_step_cfo_forced``, ``gain_step_double``, ``gain_step_down_accum``, ``gain_step_refill``
   * - ``c_sfd_check_skipped``
     - ``trn_pac_cover``
     - A weak detection reaches its ``2 * N_sfd``-th counted pass without a declaration and with fewer than ``N_sfd`` committed symbols, and is still running four cycles later, when the commit rule would have ended a strong one
     - ``noise_forced_acq``
   * - ``c_ram_double_search``
     - ``trn_pac_cover``
     - RAM error from a search pass read
     - ``ram_double_ports``
   * - ``c_ram_double_coherent``
     - ``trn_pac_cover``
     - RAM error from a coherent pass read
     - ``err_ram_double``, ``ram_double_error``, ``rearm_errors``
   * - ``c_ram_double_test``
     - ``trn_pac_cover``
     - RAM error from a read after the SFD (test or rescale pass)
     - ``err_ram_double``
   * - ``c_ram_double_first_path``
     - ``trn_pac_cover``
     - Uncorrectable word on a first-path read (``pac_rd_error``)
     - ``ram_double_ports``
   * - ``c_ram_double_window``
     - ``trn_pac_cover``
     - Uncorrectable word on a window read (``pac_win_error``)
     - ``win_busy``
   * - ``c_window_meets_first_path``
     - ``trn_pac_cover``
     - A preamble window read launched in a cycle in which a first-path read starts
     - ``win_meets_fpt_read``
   * - ``c_acq_restart``
     - ``trn_acq_cover``
     - ``acq_srch_restart``, which comes at every candidate
     - ``abort_payload``, ``abort_states``, ``acq_agc_extend_bound``, ``acq_agc_extend_late`` and 101 more
   * - ``c_acq_restart_twice``
     - ``trn_acq_cover``
     - A second ``acq_srch_restart`` in one attempt
     - ``acq_preamble_test_retry``, ``acq_timeout_test_fails``, ``arm_in_sts_next_frame``, ``false_sfd_next_frame`` and 7 more
   * - ``c_acq_detect_after_restart``
     - ``trn_acq_cover``
     - ``acq_detect`` after an ``acq_srch_restart`` of the same attempt
     - ``abort_payload``, ``abort_states``, ``acq_agc_extend_bound``, ``acq_agc_extend_late`` and 100 more
   * - ``c_acq_replace``
     - ``trn_acq_cover``
     - ``acq_srch_restart`` of a candidate found while another is under test, which it replaces
     - ``acq_timeout_test_fails``, ``arm_in_sts_next_frame``, ``false_sfd_next_frame``, ``false_sfd_next_frame_draws`` and 3 more
   * - ``c_acq_weak_detect``
     - ``trn_acq_cover``
     - ``acq_coh_start`` with ``acq_coh_strong`` low, a weak candidate that passed without the preamble test
     - ``acq_weak_candidate``, ``arm_ahead_100us``, ``arm_ahead_20us``, ``arm_ahead_20us_24db`` and 2 more
   * - ``c_acq_quarter_fail``
     - ``trn_acq_cover``
     - A candidate that leaves test without ``acq_detect`` (a strong one that fails the preamble test) with ``N`` = 1, where the test rests on the quarter products alone
     - ``false_sfd_next_frame_cfo1``, ``noise_forced_acq``, ``sts_detect_preamble_check``
   * - ``c_near_left_alone``
     - ``trn_acq_checker``
     - A confirmed crossing at the end of a pass within ``TRN_ACQ_SPAN`` positions of the candidate under test, which is left alone
     - ``abort_payload``, ``abort_states``, ``acq_agc_extend_bound``, ``acq_agc_extend_late`` and 96 more
   * - ``c_first_path_pre_edge_s4``
     - ``trn_fpt_cover``
     - Preamble first path within one tap of the CIR wrap, S = 4
     - ``fp_window_edges``
   * - ``c_first_path_pre_edge_s16``
     - ``trn_fpt_cover``
     - Preamble first path within one tap of the CIR wrap, S = 16
     - ``fp_window_edges``
   * - ``c_first_path_sts_edge_s4``
     - ``trn_fpt_cover``
     - STS first path within one tap of the window wrap, S = 4
     - ``fp_window_edges``
   * - ``c_first_path_sts_edge_s16``
     - ``trn_fpt_cover``
     - STS first path within one tap of the window wrap, S = 16
     - ``fp_window_edges``, ``sts_window_edge_s16``
   * - ``c_sts_counter_plus_one``
     - ``trn_sts_cover``
     - STS window completed on a frame sent under the counter plus one
     - ``sts_counter_off_by_one``
   * - ``c_sts_counter_minus_one``
     - ``trn_sts_cover``
     - STS window completed on a frame sent under the counter minus one
     - ``sts_counter_off_by_one``
   * - ``c_pld_burst_1``
     - ``trn_pld_cover``
     - Payload decoded with its CRC matched at 1 pulse per bit
     - ``abort_payload``, ``bp_payload_queue``, ``pld_back_to_back``, ``pld_bursts`` and 3 more
   * - ``c_pld_burst_2``
     - ``trn_pld_cover``
     - The same at 2 pulses per bit
     - ``pld_back_to_back``, ``pld_bursts``, ``pld_error_rearm``, ``pld_lengths`` and 3 more
   * - ``c_pld_burst_4``
     - ``trn_pld_cover``
     - The same at 4 pulses per bit
     - ``pld_back_to_back``, ``pld_bursts``, ``pld_cfg_extremes``, ``pld_long_preamble_ppm`` and 3 more
   * - ``c_pld_burst_8``
     - ``trn_pld_cover``
     - The same at 8 pulses per bit
     - ``pld_bursts``, ``pld_enable_mismatch``, ``pld_random``
   * - ``c_pld_burst_16``
     - ``trn_pld_cover``
     - The same at 16 pulses per bit
     - ``pld_bursts``, ``pld_noisy_multipath``, ``pld_ppm_r7``, ``pld_random`` and 1 more

Payload code and model
----------------------

``dv/gen/trn_pld_check.py`` checks the generator's payload and the model's payload unit against forms written independently of both. It runs as a suite of its own.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``pld_crc_known_answer``
     - The CRC of the nine octets "123456789" is 0x29B1 (Catalogue of parametrised CRC algorithms, CRC-16/IBM-3740) in the generator, in the model and by polynomial division
   * - ``pld_crc_random``
     - 300 random messages of 0 to 130 octets give the same CRC in the three forms
   * - ``pld_encoder_impulse``, ``pld_encoder_random``, ``pld_payload_bits``
     - The code of a single one is the two generators, 300 random inputs equal a convolution with the generator taps, and whole payloads of 0, 1, 126 and 127 octets have ``2*(8*(N + 3) + 6)`` coded bits
   * - ``pld_decoder_reference``, ``pld_decoder_clean``
     - The model's decoder equals a second decoder written in NumPy from the same rules with unbounded metrics, on 200 payloads of 0 to 127 octets with soft values in noise, and decodes 200 clean payloads to the octets sent
   * - ``pld_layout_*``
     - The coded bits read back from noise-free generated frames at the pulse positions of the frame format, derotated by the known carrier, equal an independent encoding of the octets sent, for every burst length and a 127-octet payload at +40 and -40 ppm with drift
   * - ``pld_model_*``
     - Generated frames through the model with the testbench's RF stage: every burst length, a length error, a CRC error and a 127-octet payload at 16 pulses per bit at +40 and -40 ppm end with the outcome, length octet and data sent

Register header
---------------

``dv/tb/trn_reg_table.py`` reads the register table of the interface specification. It expands the ranges (``CODE0`` to ``CODE7``, ``STS_KEY0`` to ``STS_KEY3``, ``STS_COUNTER0`` to ``STS_COUNTER3``), takes every field written as a name and a bit range, copies the fields of the register named in "Same bits as", and reads the access type of each ``CTRL`` field after its range. It fails on a row it cannot parse: a wrong number of cells, an offset, name, access type or reset value of the wrong form, a field name followed by a bit range it cannot read, a range whose names and offsets do not agree, overlapping fields, or an offset listed twice. The ``reg_map`` case takes its register list from the same parser.

Run with ``--header sw/trn_rx_regs.h``, it writes a C program that includes the header and prints ``TRN_RX_<REG>_OFFSET``, ``TRN_RX_<REG>_RESET`` and, for every field, ``TRN_RX_<REG>_<FIELD>_SHIFT`` and ``TRN_RX_<REG>_<FIELD>_MASK``. It compiles the program with ``gcc -std=c99`` and ``g++ -std=c++11``, both with ``-Wall -Wextra -Werror -pedantic``, runs it and compares every value with the table. It also compares ``TRN_RX_PRE_WIN_BASE``, ``TRN_RX_PRE_WIN_WORDS``, ``TRN_RX_STS_WIN_BASE`` and ``TRN_RX_STS_WIN_WORDS`` with the base and size that the Read windows section gives. A missing name fails the compile, and an ``_OFFSET`` name in the header with no row in the table is a mismatch. The check is the suite ``reg_header`` of ``dv/suites.txt``.

Sequence polarities
-------------------

The model's AES-128 is its own implementation, and the generator's polarities come from the ``cryptography`` package, so the two are independent. Two suites check them:

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``model_aes_fips197``
     - The S-box entries of FIPS-197 Section 5.1.1, the key expansion of FIPS-197 Appendix A.1 (words ``w[4]`` and ``w[43]``), and the cipher examples of FIPS-197 Appendix B and Appendix C.1
   * - ``model_sts_counter_mode``
     - The four output blocks of NIST SP 800-38A Appendix F.5.1 (CTR-AES128), taken bit by bit as pulse polarities, and the counter carry from all ones to zero
   * - ``sts_aes_random``
     - 200 random keys and blocks, model against ``cryptography``
   * - ``sts_polarity_crosscheck``
     - The polarities of 23 frames of 8 to 32 blocks, model against the generator, with counters of all ones, of 64 low ones and one block from the wrap
   * - ``sts_gen_wrong_key``, ``sts_gen_counter_offset``
     - The generator's wrong key reaches the key registers, and an offset of 1 sends exactly blocks 1 to ``B`` of the receiver's sequence
   * - ``sts_gen_early_copy``
     - The early copy leads a noise-free frame by 10 samples and has no energy in the STS

The first two run in the model self-test and the others in ``dv/gen/trn_sts_check.py``, which loads the model library with ``ctypes``. The same script also runs generated frames through the model's STS window and checks what the sequence unit specification implies for them:

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``sts_window_rules_0`` to ``sts_window_rules_5``
     - The window rules written out a second time in NumPy, sample by sample, against the model's sequence unit alone (``trn_unit_sts_*``), on random samples with polarities from ``cryptography``: 8 to 32 blocks, S = 4 and 16, random ``s``, ``q`` and ``d``, late and early slips before ``s``, between ``s`` and the window and inside it, the SFD taken after the pass end as the model does. Every tap, the saturation flag, the end sample, every tracking event and the middle pulse must agree. Trial 3 drives the centre column past full scale, trial 4 has tracking off, and trial 5 puts an early slip on the last window position
   * - ``sts_window_clean``
     - A clean frame (L = 31, one path at an integer delay, 1,024 pulses) succeeds with a final window whose largest tap is tap 128, more than 20 times the rms of the other taps of its row, and not saturated
   * - ``sts_window_wrong_key``, ``sts_window_counter_plus_one``, ``sts_window_counter_minus_one``
     - The same frame sent under another key or counter leaves no tap above a fifth of the clean peak, and no tap above 5 times the rms of its row
   * - ``sts_window_early_copy``
     - With a 0 dB copy of the preamble and SFD 3 m ahead, the STS peak is on tap 128 or 138 (the window follows whichever path the preamble peak took), the STS CIR 10 taps ahead of its peak holds less than a tenth of the peak, and the preamble CIR there more than half of its peak
   * - ``sts_cross_check_clean``, ``sts_cross_check_early_copy``
     - The clean frame ends in success with the STS timestamp within 64 units of the preamble timestamp, and the early copy ends in the path mismatch or the STS quality error with the STS timestamp 600 to 680 units (about 3 m) after the preamble timestamp. The copy takes the preamble first path, and the STS tracking then follows tap 128, where the copy has no STS, so the STS amplitude can fall below ``AMP_MIN`` before the path test is reached
   * - ``sts_cross_check_wrong_key``, ``sts_cross_check_counter_plus_one``, ``sts_cross_check_counter_minus_one``
     - The frames sent under another key or counter end in the STS quality or the path mismatch error
   * - ``sts_window_ppm_plus40``, ``sts_window_ppm_minus40``
     - A 4,096-pulse STS at +40 and -40 ppm keeps its peak within one tap of 128 and more than 0.8 of the height of the same frame at 0 ppm

Sequence integrity
------------------

``make measure-sts`` runs thirteen cases of 200 frames each and one sweep, four at a time. A frame counts as flagged when its report is not a success. Beside each figure the measurement prints how many frames the STS checks flagged (STS quality and path mismatch) and how many ended in an earlier error, with their codes. The targets are at most 1% of clean frames flagged and at least 99% of the others. The measurement also prints the STS peak-to-noise ratio of the frames that reached the STS check and the distance of the STS timestamp from the preamble timestamp of every path mismatch. Every report is also compared with the model, as in every case.

.. list-table::
   :header-rows: 1

   * - Case
     - Frames
   * - ``measure_sts_clean``
     - Clean frames: L = 127, S = 4, 32 preamble symbols, a 1,024-pulse STS, four-path channels and a carrier offset uniform in -40 to +40 ppm with its sample drift. The generator sets 20 dB preamble peak-to-noise over all 32 symbols (``pnr_db`` 20 with no ``pnr_symbols``), about 5 dB per symbol. The frames commit about 15 passes, so their CIR holds about 17 dB. ``SFD_CFG`` is 0x1028 (``TIMEOUT`` 40, ``MISMATCH_MAX`` 1)
   * - ``measure_sts_wrong_key``, ``measure_sts_early_copy``
     - As above, sent under a wrong key, or with a copy of the preamble and SFD 3 m ahead at the level of the first path
   * - ``measure_sts_ppm_4096``
     - Clean frames as above with a 4,096-pulse STS at 36 to 40 ppm of either sign (100 frames each), which test the drift slips and the STS tracking over the longest window
   * - ``measure_sts_wrong_key_4096``
     - Frames as ``measure_sts_wrong_key`` with a 4,096-pulse STS
   * - ``measure_sts_clean_cir20``, ``measure_sts_wrong_key_cir20``, ``measure_sts_early_copy_cir20``
     - The frames of the first three sets (same seeds) at the operating point of ``make measure-timing``: 20 dB over 18 symbols, the count these frames commit, so 2.5 dB more per symbol, with the reset ``SFD_CFG``
   * - ``measure_sts_counter_cir20``
     - Frames at the same operating point sent under the programmed counter plus one (100 frames) and minus one (100 frames)
   * - ``measure_sts_clean_4096_cir20``, ``measure_sts_wrong_key_4096_cir20``, ``measure_sts_counter_4096_cir20``, ``measure_sts_early_copy_4096_cir20``
     - The four kinds of frame at the same operating point with a 4,096-pulse STS
   * - ``sweep_sts_early_copy_lead``
     - A sweep, not a target: early copies 0.6, 0.9, 1.2 and 1.5 m ahead at the level of the first path, 50 frames each, at the same operating point with a 1,024-pulse STS. It shows the lead down to which the path test catches a copy

The first five sets were meant to run at the timing operating point, but they spread the 20 dB over all 32 symbols and use a stricter ``SFD_CFG``. They stay as they are, so that their figures can be compared from release to release, and the ``_cir20`` sets give the frames of the targets at the operating point of the timing target.

Frames that end before the STS check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the last run of ``make -f dv/tb/Makefile measure`` every report of these sets equalled the model bit for bit, so the block and the model lose the same frames. Besides the outcome codes, the measurement prints the committed symbols of every code and the carrier residual after the estimate (the truth less report word 3). The losses come from the operating point and the settings of the first four sets, not from a difference between block and model. At about 5 dB per symbol with ``MISMATCH_MAX`` 1, frames that commit as many passes as the received ones still miss the SFD and end in the SFD timeout, and frames that commit few passes end with a CIR below ``FP_QUALITY`` (6.0). The ``_cir20`` sets show the same frames 2.5 dB stronger per symbol with the reset settings (see Results). At 36 to 40 ppm gross carrier estimates add to the SFD timeouts.

Early copies at a high signal level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make sweep-sts`` runs two sweeps with no target of their own, two cases at a time. It is not part of ``make test``. They test the path test where the STS CIR away from the channel holds the cross terms of the pulses with the channel, far above the operating point of the integrity sets. Each frame is drawn once and sent three times: clean, with a copy of the preamble and SFD 16 samples (4.80 m) ahead, and with a copy 3 m (10 samples) ahead, both copies at the level of the first path. A lead of exactly 16 samples puts the path taps in the row of the first path. The frames are L = 127, S = 4, 32 preamble symbols and a 1,024-pulse STS, with a delay of 100 to 400 samples, a carrier offset of up to 40 ppm and the registers of ``measure_timing``.

The generator sets the level with ``amplitude`` and ``noise_rms`` instead of a peak-to-noise target. Their ratio is the pulse-to-noise amplitude ratio of the first path, the pulse peak over the rms of the complex noise on one sample, and the sweeps use 5 and 20 with ``noise_rms`` 1.0. That gives a preamble CIR of about 35 and 47 dB per symbol, and the frames commit 20 symbols.

.. list-table::
   :header-rows: 1

   * - Case
     - Channel
     - Attempts
   * - ``sweep_sts_early_copy_strong_single``
     - One path
     - 50 frames at each ratio, each clean and with both copies, 300 in all
   * - ``sweep_sts_early_copy_strong_multipath``
     - The channels of the integrity sets (``count`` 4, the first path and four later ones)
     - As above

A frame counts as flagged when its report is not a success. The figures split the flagged frames into the STS checks and earlier errors, for each channel, ratio and form, and every report is compared with the model as in every case.

Every clean frame of the sweeps ends in success. The copies that pass end in success with the STS timestamp 1,012 to 1,029 units (16 samples) or 639 and 655 units (10 samples) after the preamble timestamp, so the distance test found them and the path test let them through. On one path every copy that passed had an STS peak-to-noise ratio of 110 or more, and 12 of the 60 copies 16 samples ahead that reached the path test above a ratio of 100 passed, against none of the 10-sample copies. In the multipath channels 3 of the 89 copies that reached the path test below a ratio of 100 passed, at 92.0 to 95.3, where the first-path specification gives about 0.5% for a lead of more than five samples.

The STS CIR of these frames, read from the model, shows two causes. The cross term of a path at a lag of one pulse or more is a real multiple of the channel tap, because the polarities are real, so its magnitude is half-normal and exceeds three times its mean far more often than the complex noise that ``PATH_MULT`` was set from. The two path taps also lie in rows of different level when a pulse falls near one sample, and the mean over both rows then puts the threshold near 1.5 times the level of the stronger row. In segment 4 of ``sweep_sts_early_copy_strong_multipath`` (ratio 5, 16 samples ahead), for example, the path tap holds about 1,410, its own row about 560 and the other row about 330 on average, so the tap passes 3.0 times the mean of the 16 reference taps but not 3.0 times the mean of its own row.

Next frame after a failed one
-----------------------------

``make -f dv/tb/Makefile measure-recovery`` measures the recovery target on the input of ``false_sfd_next_frame``. Each of its ten cases draws 40 segments, each with a failed frame at a delay of 100 to 348 samples after the arm and the next frame a given distance (plus up to one sample) after the last STS pulse of the failed frame. Every draw is armed by the host with ``AUTO_REARM`` set, and the host commits the next frame's set on every error report. When the segment has ended, the testbench waits 6,000 cycles, long enough for the first path and the report of an attempt that declared the next frame's SFD late in its preamble, clears ``AUTO_REARM`` and aborts a running attempt, so that the next draw starts from an arm of its own. A draw counts as missed when none of its reports is a success with a timestamp within 30 cm of the next frame's marker. The target is the requirement that every error path acquires the next frame, so a case fails when it misses one. Every report that is not aborted is compared with the model, as in every case.

.. list-table::
   :header-rows: 1

   * - Case
     - Next frame after the last STS pulse
     - Registers apart from those of ``false_sfd_next_frame``
   * - ``measure_next_frame_1500``
     - 1,500 samples
     - None
   * - ``measure_next_frame_8000``
     - 8,000 samples
     - None
   * - ``measure_next_frame_14000``
     - 14,000 samples
     - None
   * - ``measure_next_frame_1500_sfd24``
     - 1,500 samples
     - ``SFD_CFG`` 0x00002018 (``TIMEOUT`` 24)
   * - ``measure_next_frame_1500_mag5``
     - 1,500 samples
     - ``ACQ_CFG`` 0x00081055 (``MAG_SHIFT`` 5)
   * - ``measure_next_frame_1500_cfo1``
     - 1,500 samples
     - ``ACQ_CFG`` 0x0001105A (``CFO_SYMBOLS`` 1)
   * - ``measure_next_frame_1500_cfo2``
     - 1,500 samples
     - ``ACQ_CFG`` 0x0002105A (``CFO_SYMBOLS`` 2)
   * - ``measure_next_frame_1500_cfo4``
     - 1,500 samples
     - ``ACQ_CFG`` 0x0004105A (``CFO_SYMBOLS`` 4)
   * - ``measure_next_frame_1500_cfo15``
     - 1,500 samples
     - ``ACQ_CFG`` 0x000F105A (``CFO_SYMBOLS`` 15)
   * - ``measure_next_frame_1500_low``
     - 1,500 samples
     - None, with a pulse peak of 2.5 ADC steps in place of 12 in both frames

The four ``CFO_SYMBOLS`` cases and ``measure_next_frame_1500_low`` have the seed of ``measure_next_frame_1500``, so they play exactly its draws with only ``CFO_SYMBOLS`` or the pulse peak changed. At a pulse peak of 2.5 the STS of the failed frame gives weak candidates, which pass without the preamble test and get no preamble check.

Each case prints one line of the form ``next frame missed M of 40 at D samples``, followed by the report codes over its draws.

Accumulated SNR and the detector
--------------------------------

The accumulated SNR of a frame is the matched-filter SNR of its strongest path for one symbol times the number of preamble symbols. For a path of complex gain ``g``, a code with ``Nnz`` non-zero chips, the pulse energy ``Ep`` on the sample grid (the sum of the squared pulse samples, 1.75 for this pulse at any sample phase) and complex noise of variance ``sigma^2`` per sample, it is

``SNR_acc = Npre * |g|^2 * Nnz * Ep / sigma^2``

The generator takes ``noise_rms`` and ``acc_snr_db`` and sets the amplitude from this formula. At 15 dB over 32 symbols a symbol carries 0 dB.

The ternary matched filter correlates with the code only, not with the pulse, so its output at the peak carries ``|g|^2 * Nnz * h0^2 / sigma^2`` per symbol, where ``h0`` is the pulse sample nearest the peak. That is 2.4 dB below the ideal figure when a sample falls on the pulse centre and 3.5 dB below it halfway between. The pulse filter of the search combines adjacent outputs, whose noise is independent, and recovers most of the loss. ``dv/gen/trn_detect_calc.py`` computes the loss of such a filter against the whole pulse, taking for every sample phase the best of the integer alignments:

.. list-table::
   :header-rows: 1

   * - Filter over adjacent outputs
     - Sample on the pulse centre
     - Halfway between (worst)
     - Mean over the sample phase
   * - Code only (``1``)
     - 2.43 dB
     - 3.47 dB
     - 2.77 dB
   * - ``1, 2, 1``
     - 0.11 dB
     - 0.89 dB
     - 0.37 dB

The mean of the loss in dB and the loss of the mean SNR differ by at most 0.01 dB.

Ideal detector
~~~~~~~~~~~~~~

The bound for the search is an ideal noncoherent detector. It knows the code, the pulse and the noise variance. For every position ``d`` on the sample grid it correlates each of the 32 preamble symbols with the pulse-shaped code, normalised so that noise gives unit variance, and sums the squared magnitudes:

``T[d] = sum over i = 0 .. 31 of |z[d + i*P]|^2 / sigma^2``

On noise alone ``T`` has the Gamma(32, 1) distribution. The threshold is set for a given false-alarm rate per window of ``P`` positions, with the positions taken as independent (``P = 1016`` for L = 127 and S = 4). With exact timing, the detection probability follows from the noncentral chi-square distribution, which ``dv/gen/trn_detect_calc.py`` prints when it is run on its own:

.. list-table::
   :header-rows: 1

   * - Per-symbol SNR with the pulse matched
     - -3 dB
     - -2 dB
     - -1 dB
     - 0 dB
     - +1 dB
     - +2 dB
     - +3 dB
   * - Detection, 32 symbols, 1,016 positions, 1% false alarms per window
     - 4.8%
     - 12.5%
     - 29.2%
     - 56.1%
     - 83.2%
     - 97.1%
     - 99.8%

At 15 dB accumulated SNR a symbol carries 0 dB, so even an ideal noncoherent detector with exact timing detects only 56% of the frames at 1% false alarms, and the acquisition target of 99% is out of reach of any noncoherent detector at this operating point.

``make measure-acq`` runs the same detector (``IdealBound`` in ``dv/gen/trn_detect_calc.py``) on the analog frames and noise windows of the measurement, before quantization. A noise window raises a false alarm when its largest ``T`` over the ``P`` positions crosses, and a frame is detected when a position within one sample of its true delay crosses. Because the frame delays fall anywhere between samples, it detects fewer frames than the table gives. The generator hands the noise-free signal over separately, so the same frames can be run with the signal lowered. The implementation loss is the smallest lowering, in steps of 0.01 dB, at which the ideal detector detects no more frames than the block, at the larger of the target and the block's measured false-acquisition rate.

A detection counts for the target whatever happens after it, but a late one leaves no preamble for the accumulator. The detected peak is repeated ``m`` symbols later in coherent pass 0, where ``m`` is the smallest integer for which ``m*P - P/4`` reaches ``(N + 2)*P + 768`` (``m = 12`` for ``P = 1016`` and ``N = 8``). The measurement therefore also reports the detections that the model makes within one sample of the true peak and early enough for coherent pass 0 to hold a preamble symbol, which the testbench reads from the model for every attempt (``MODEL_DETECT`` lines in the log). Beside them it runs the ideal detector on the first ``Npre - m`` symbols (20 of 32 here), with the loss computed the same way. It also reports how many detected frames end in success, which depends on the carrier estimate and the accumulator as well as on the detector.

The measurement also counts, for the RTL and for the model, the frames in which ``acq_detect`` comes and the attempt is not ended by the preamble check of the accumulator within six coherent passes, and it checks this count against the detection target as well. An outcome other than the acquisition timeout shows that ``acq_detect`` came, but the report does not say how many coherent passes an SFD timeout took. That count comes from the model's trace of the same attempt (``MODEL_COHERENT`` lines in the log, or the model itself with ``--model-only``), which is valid because the report equals the model bit for bit. An SFD timeout within six passes is the preamble check's when ``SFD_CFG.TIMEOUT`` is 6 or more. With a smaller ``TIMEOUT`` the two cannot be told apart, and the measurement counts such attempts apart and fails.

Search detector
~~~~~~~~~~~~~~~

The search loses against the bound in three places:

- The pulse filter (1, 2, 1) behind the ternary filter loses 0.36 dB on average over the sample phase of the pulse and 0.89 dB at worst, where the code-only magnitude would lose 2.76 dB and 3.47 dB.
- The leaky sum (``k = 5``) weights the first of 31 symbols by ``a^30 = 0.39``.
- The detector tests every pass, not only the last, and it must keep the false-alarm rate of all those tests below the target. The threshold table sets ``10^-6`` per position and pass, and a detection needs two crossing passes at one position (``CONFIRM`` = 1).

``dv/gen/trn_detect_calc.py --search`` runs the Pass statistics, Threshold and Decision rules of the acquisition specification by Monte Carlo, in integer arithmetic with the threshold table of ``scripts/gen_acq_tables.py``. The magnitudes are exponential with a mean of 200 and independent between positions and passes, with the signal at one position, over 1,016 positions, 31 passes, ``k = 5``, ``THR`` = 1.0, ``CONFIRM`` = 1 and 4,000 searches per row:

.. list-table::
   :header-rows: 1

   * - Per-symbol SNR at the search magnitude
     - Searches that detect
     - Ideal bound
   * - Noise only
     - 0.40%
     - 1% by construction
   * - 0 dB
     - 32.4%
     - 56.1%
   * - -0.4 dB
     - 24.7%
     - 44.5%
   * - -0.9 dB
     - 15.5%
     - 31.5%

At -0.4 dB, the average loss of the pulse filter, the detector is 31 points below the bound of a 0 dB symbol and 0.82 dB of SNR behind the bound at the same SNR (the bound reaches 24.7% at -1.22 dB). At 0 dB it is 0.86 dB behind. Most of that is the price of testing 30 passes instead of one. The same calculation with ``--trials 400 --passes 2000 --positions 248`` (a search left running for about 1.5 ms) detects on noise in 0.75% of searches (3 of 400), because the table entry of pass 63 is kept from then on and lies above the steady-state quantile.

A case sets the signal level in one of three ways, each for the strongest or first path of the frame and for complex noise of ``noise_rms`` ADC steps per sample: ``acc_snr_db`` (the accumulated SNR above), ``symbol_snr_db`` (the same for one symbol, ``SNR_acc / Npre``) or ``pnr_db`` (the CIR peak-to-noise ratio below).

CIR peak-to-noise ratio
-----------------------

The timing target holds at a CIR peak-to-noise ratio (PNR) of 20 dB, and that is the PNR of the CIR that the first-path search reads: the committed preamble CIR, the coherent sum of the ``N`` passes that the accumulator committed (report word 9). Its peak is ``N * Nnz * A * max|h|`` and the noise of one tap has variance ``N * Nnz * sigma^2``, where ``A`` is the signal amplitude, ``h`` the channel response on the sample grid (the sum of the raised-cosine pulses of every path at its fractional delay, first path of unit gain), ``Nnz`` the non-zero chips of the code and ``sigma^2`` the noise variance per sample. So

``PNR = N * Nnz * A^2 * max|h|^2 / sigma^2``

grows by 3 dB for every doubling of ``N``. The generator cannot know ``N``, because it depends on when the block detects the frame, so a case gives ``pnr_db`` together with ``pnr_symbols`` and the generator sets ``A`` for that PNR at ``N = pnr_symbols``. ``measure_timing`` uses 32-symbol preambles of L = 127 with ``pnr_db`` 20 at ``pnr_symbols`` 18, the mean number of passes that these frames commit after detection, the carrier estimate and the refill symbol (10 to 20, measured with ``make measure-timing``). A symbol then carries 7.4 dB at the peak tap.

For every frame, ``make measure-timing`` prints the PNR that the generator set at the ``N`` that the block reported (``pnr_db + 10*log10(N / pnr_symbols)``) beside the PNR that the block reports in word 6. The block's figure is an amplitude ratio, the magnitude of the peak tap over the mean magnitude of the noise window, and it is printed as ``20*log10`` of that ratio. The magnitude of the first-path specification follows the amplitude of a tap to within 0.2% at any phase, and for complex Gaussian noise its mean is ``sqrt(pi)/2`` times the noise RMS. At a true PNR of 20 dB the block's figure therefore reads 21.05 dB, less what drift and carrier residual take from the peak.

Timing model
------------

``dv/gen/trn_timing_model.py`` is the floating-point model of the preamble timing. It takes the analog samples of the frame (before quantization and AGC), removes the true carrier offset, and sums the matched filter outputs of the last ``N`` preamble and +1 SFD symbols, where ``N`` is the symbol count of the block's report. Each symbol is aligned to the nearest whole sample of its drifted position, and the leftover fraction is added back exactly, so the model follows the drift without error. It then applies the rules of the first-path specification in floating point with the exact magnitude ``sqrt(I^2 + Q^2)``: the noise window, the two thresholds, the leading edge, the walk to the first local maximum and the parabolic fit. The magnitude of the block differs from it by a constant factor and a ripple of at most 0.2% with the carrier phase, so the model needs no turn of its CIR. The ranging marker is the first path of the last SFD symbol plus ``2S + 1024`` samples.

Differences from the block
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make measure-timing`` lists every frame whose timestamp lies more than a quarter sample (16 time base units) from this model, with its cause. For each such frame the runner runs the reference model on the same pins and takes its intermediate values (committed CIR, first-path tap and fraction, drift correction, SFD pass time and pending slip). It finds the fractional shift at which the C CIR best matches the floating-point CIR (least squares over all taps with a complex gain, in steps of 1/256 sample), and splits the difference into three parts:

- the drift correction of the block against that shift, named drift correction,
- the fixed-point search against the floating-point rules run on the C CIR, named noise estimate or threshold arithmetic when the two find different taps and interpolation rounding when they find the same tap,
- the floating-point rules on the two CIRs, named carrier residual when the carrier left after the estimate of report word 3 turns the CIR by more than 45 degrees over the committed passes, different leading-edge tap when the two CIRs give different taps, and other otherwise.

The largest part names the cause. On the block (``make measure-timing``), one frame lies more than 16 units from the model: segment 93, -8.85 cm, by a carrier residual that turns its CIR by 55 degrees over the committed passes, 9% of the squared difference over the 199 frames. An earlier run on the reference model alone, before the two-pass false-SFD test, gave the same frame under a different leading-edge tap and a second frame (segment 112, -7.62 cm, a turn of 127 degrees) by a carrier residual. In that run the fixed-point search differed from the floating-point rules on the same CIR by 0.13 cm RMS over 194 frames, so nearly all of the 2.13 cm lies in the CIR and its drift correction. The split between those two (1.70 cm and 2.77 cm RMS) is not sharp, because the two parts partly cancel and the fitted shift moves the difference between them. The CIRs differ because the block commits its own passes while the model sums the last ``N`` symbols, and because of the carrier residual and the ADC.

Results
-------

These results were taken from runs of this release and earlier ones, as each row says. The rows ``measure_acq``, ``measure_timing``, ``measure_pld_r7``, ``measure_sts_*`` and ``sweep_sts_early_copy_lead`` and the measurement in Next frame after a failed one come from one run of ``make -f dv/tb/Makefile measure`` on this release, six cases at a time on a machine of 8 cores that also ran a layout and a ``ci`` set. The tests that fail are listed in ``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Result
   * - ``ci`` set
     - ``make -f dv/tb/Makefile ci``
     - 56 cases, 52 pass in 195 s with four cases in parallel, including the build. ``level_drop_late`` failed in that run, before the faint-pass rule of the level passes, and ``arm_ahead_20us_24db``, ``carrier_residual_sweep`` and ``carrier_residual_sweep_8db`` fail on frames whose 1,024-pulse STS ends in the STS quality error. Every scored report and every CIR read back equals the model
   * - One-sample property
     - ``make -f dv/tb/Makefile ci``
     - Held on all 170 delayed frames of ``one_sample_200``
   * - Gain steps at constant input level
     - ``make -f dv/tb/Makefile ci``
     - ``gain_step_up_accum``, ``gain_step_down_accum``, ``gain_step_refill`` and ``gain_step_two_close`` end in success with exactly the planned steps, their reports equal the model and every CIR tap read back equals the model's exact sum
   * - Re-arm after an error
     - ``make -f dv/tb/Makefile ci``
     - 14 cycles after the first word of the error report for each of the four errors of ``rearm_errors``. 18 cycles after the outcome for each of the six acquisition timeouts of ``rearm_fifo_room`` whose report fits in the FIFO, and 1,045 cycles for the seventh, which waits for room until ``m_axis_tready`` returns
   * - Next frame after a failed one
     - ``make -f dv/tb/Makefile ci``, ``make -f dv/tb/Makefile measure-recovery``
     - Run on the RTL and model with the candidate rules of the acquisition unit and both rules of the preamble check. ``false_sfd_next_frame`` ends the first frame in the false SFD. The re-armed attempt takes 13 candidates on the STS, the gap and the next frame, restarts its search at each, and detects the next frame with the 13th after none of the first 12 has passed. The re-arm comes 14 cycles after word 0 of the error report, and the next frame is received with its timestamp 0.00 cm from its marker. ``sfd_timeout_next_frame``, ``arm_in_sts_next_frame`` and ``sts_error_payload_next_frame`` receive it as well, and so do ``false_sfd_next_frame_draws`` and ``false_sfd_next_frame_cfo1`` in all three draws, the latter after six SFD timeouts of attempts between the two frames. In ``acq_preamble_test_retry`` the candidate on the last STS pulses fails its test, and the next frame is received in the same attempt. Every report equals the model. In ``sts_detect_preamble_check`` the first attempt takes a strong candidate on the STS that passes the quarter test, and its level pass 5 of -1 ends it by the negative rule at pass 12 with two commits. No attempt declares an SFD, the set committed before the arm stays fresh, and the re-armed attempt receives the next frame with its timestamp 0.00 cm from its marker. ``make -f dv/tb/Makefile measure-recovery`` with the negative and commit rules misses the next frame in 0 of 40 draws at 1,500 samples, 0 at 8,000, 1 at 14,000, 0 at 1,500 with ``SFD_CFG.TIMEOUT`` 24, 0 with ``MAG_SHIFT`` 5, 2, 2, 1 and 4 with ``CFO_SYMBOLS`` 1, 2, 4 and 15, and 7 at a pulse peak of 2.5, with every report that is not aborted equal to the model. With the two rules of the previous release (a second miss while ``N = 1``, and fewer than ``N_sfd`` commits at pass ``2 * N_sfd - 1``) the same cases missed 0, 0, 1, 0, 0, 2, 1, 1, 4 and 7. Two other forms of the negative rule were measured on the same cases and left out: applied to weak detections as well it missed 0 at 14,000 but 24 at a pulse peak of 2.5, because attempts ended early are re-armed onto the STS and then hold the search through the next preamble, and with ``A`` taken from the first -1 of the pattern (4) it flagged 29.0% of ``measure_sts_clean`` and 1.5% of ``measure_sts_clean_cir20``, because an empty SFD symbol can score -1 on noise. On the RTL before the candidate rules the same cases missed 11, 2, 0, 5, 9, 17, 15, 4, 7 and 10 of 40
   * - Abort to idle
     - ``make -f dv/tb/Makefile ci``
     - 4 cycles in ``SEARCH``, ``CFO``, ``ACCUM`` and ``STS`` (``abort_states``), and 4 cycles with the FIFO full and the writer waiting (``fifo_wait_abort``), where all 15 packets complete once ``m_axis_tready`` returns
   * - ``measure_acq``
     - ``make measure-acq``
     - Detection 46 of 200 frames (23.0%) against the target of 99%, false acquisition 1 of 200 windows (0.5%) against the target of 1%. The model gives the same outcome on all 400 attempts and the RTL equals it bit for bit. The ideal detector on all 32 symbols at 1% false alarms detects 94 of the 200 frames (47.0%) and raises 2 false alarms on the 200 windows, so the detection loss of the block is 1.13 dB. Of the model's detections, 45 fall within one sample of the true peak and 13 of those in time for coherent pass 0 to hold a preamble symbol, against 42 for the ideal detector on the first 20 symbols, a loss of 1.28 dB. The preamble check ends none of the 46 detections, so all 46 count for the target without it as well. A preamble at 0 dB per symbol rarely gives a strong candidate (see the acquisition unit specification, Preamble test), so most candidates pass untested and get no preamble check. None of the detected frames ends in success
   * - Arm ahead of the frame
     - ``make -f dv/tb/Makefile ci``
     - ``arm_ahead_0us``, ``arm_ahead_20us``, ``arm_ahead_100us``, ``arrival_after_arm`` and ``search_long`` pass, every frame with its timestamp within 15 cm, and ``acq_strong_l31`` passes all 12 frames. ``acq_agc_steps_noise`` ends all 20 windows in the acquisition timeout with 8 gain steps each, and so do ``acq_quiet_noise_l127`` and ``acq_quiet_noise_l31``
   * - ``measure_timing``
     - ``make measure-timing``
     - With 32-symbol preambles at 20 dB over 18 symbols and the reset SFD settings (``CORR`` 0.5625, the two-pass false-SFD test), 199 of 200 frames give a timestamp and frame 199 (+40 ppm) ends in the STS quality error. No frame ends in a false SFD or an SFD timeout. The PNR set at the reported symbols was 18.2 to 20.7 dB (mean 20.1 dB), and word 6 reads 21.0 dB on average. The 199 timestamps are 3.58 cm RMS from the truth (target 5 cm) and 2.13 cm from the floating-point model (target 1 cm). One frame (93) lies more than 16 units from the floating-point model, by a carrier residual (see Differences from the block). The RTL equals the model on all 200 attempts, and every figure is the same as before the candidate rules. Before the two-pass test and the new ``CORR``, with the one-pass test and ``CORR`` 0.625, 193 of 200 frames gave a timestamp. The model's pass trace (``TRN_MODEL_DEBUG``) of the run with ``CORR`` 0.625 shows, over its 197 received frames, that the first test pass gave ``r`` of -0.2 on average with a spread of 52.4 (2 above 128), and the sum of both test passes -1.5 with a spread of 78.0 (at most 213, none above 256)
   * - Carrier pull-in
     - ``make -f dv/tb/Makefile ci``
     - ``carrier_residual_sweep`` (5 dB per symbol) and ``carrier_residual_sweep_8db``: every frame whose residual against the estimate lies within +-20 kHz reaches a preamble timestamp, but 6 of 11 at 5 dB and 2 of 10 at 8 dB then end in the STS quality error of their 1,024-pulse STS. Before the cross-check was merged, 11 of 11 and 10 of 10 gave a timestamp within 7.1 cm of the truth. ``carrier_ppm_extremes``: all 8 frames at +40 and -40 ppm give a timestamp, the worst 7.55 cm from the truth
   * - Drift, level changes, quality and AGC window
     - ``make -f dv/tb/Makefile ci``
     - ``drift_fraction``: all 12 frames at +-15 and +-40 ppm within 3 cm of the truth. ``gain_step_single`` passes bit-exact with its -10 dB drop. ``noise_forced_acq``: 200 of 200 windows acquire and none reports success. ``agc_window_short``: each frame takes at most two gain steps with ``WIN_LOG2`` 8. ``level_drop_late`` passes bit-exact with the model, run alone with the SFD and gain-step cases
   * - STS window
     - ``make -f dv/tb/Makefile ci``
     - On the RTL with the sequence unit and the STS first path, all eight ``sts_*`` cases pass: every one of the 256 STS taps read at 0x1000 equals the model after each attempt, including 4,096 pulses at +40 and -40 ppm with slips and tracking events, every report word equals the model including the STS first path, the cross-check outcome and the NCO phase of word 14, ``STS_STATUS`` follows the fresh rule, a stale key ends in the STS quality error, a wrong key or counter in the STS quality or path mismatch error, and the 3 m copy in one of the two
   * - Window edge, last SFD pass, RAM error
     - ``make -f dv/tb/Makefile ci``
     - ``sts_window_edge_s16``: the STS first path lies on tap 0 with fractions of 14/64 and 20/64 and on tap 1 with -31/64, the preamble first path on tap 120 or 121, both CIRs and all reports equal the model, and the timestamps equal the truth to 0.01 cm. ``sfd_last_symbol``: the model declares the SFD in pass 16 for both L = 31 frames and in pass 9 for the S = 16 frame, the three are received with ``TIMEOUT`` at that pass and end in the SFD timeout in ``ACCUM`` with one pass less, all six bit-exact. ``err_ram_double``: the RAM error in ``ACCUM`` and in ``STS`` equals the model bit for bit, and the next frame and its CIR too
   * - Errors that meet
     - ``make -f dv/tb/Makefile ci``
     - ``err_meet_units``, ``err_meet_abort``, ``err_meet_timeout`` and ``err_meet_search`` pass: every forced pair ends in the code of the smaller priority number, in the state of its cycle, with the first-path fields zero. An abort in the timeout cycle ``A + 1025`` ends aborted and one in ``A + 1026`` finds the timeout report, a detection in ``A + 1024`` enters ``CFO``, and a detection in ``A + 1025`` loses against the timeout unless the CIR is held. Aborts reach idle in 2 to 4 cycles
   * - Two chains
     - ``make -f dv/tb/Makefile dual``
     - ``dual_phase``: the chains load their NCO 5 to 9 symbols apart, all 8 reports equal the model, and the STS first-path tap phases differ from the channel phase by 75.7, -167.1, 143.4 and 102.6 degrees uncorrected and by 0.44, 0.41, 0.03 and -0.27 degrees after the correction by word 14. The run takes about a minute after a build of about 6 minutes on a loaded machine
   * - Payload
     - ``make -f dv/tb/Makefile ci``
     - All thirteen ``pld_*`` cases pass on the RTL with the payload unit and the sequencer's payload state: every report word, payload word, ``m_axis_tkeep`` and packet length equals the model, every ``TRN_OK`` payload equals the octets sent, ``PLD_STATUS`` equals the model after each attempt of the cases that read it, and all 15,241 payload tracking events of the 47 attempts that send them equal the model's. That includes 127 octets at 16 pulses per bit at +40 and -40 ppm after a 4,096-pulse STS (``pld_ppm_r7``), and the noisy frames of ``pld_noisy_multipath``, whose soft values spread over their range and whose weakest frame ends in the length error on a wrongly decoded length octet, as in the model. The re-arm after a CRC error and after a length error takes 14 cycles from the first word of the error report (``pld_error_rearm``). Before the payload tracking groups were widened to eight pulses, the front end dropped the fifth and sixth waiting update, which only ``pld_noisy_multipath`` showed in the reports, because its soft values are not saturated
   * - ``measure_pld_r7``
     - ``make measure-pld``
     - 20 of 20 frames received with every octet right, and all 20 reports and payloads equal to the model. The case took 239 s of simulation on one core, because each frame spans about 215,000 cycles
   * - ``measure_sts_*``
     - ``make measure-sts``
     - On the RTL with the reset ``STS_LIMITS`` 0x008003E0 and ``PATH_LIMIT`` 0x00300080, counting every report but success as flagged. At the timing operating point with a 1,024-pulse STS: wrong key 200 of 200 (198 by the STS checks, 2 by SFD timeouts), counter off by one 200 of 200 (199 and 1), early copy 3 m ahead 199 of 200 (196 by the STS checks, 167 of them path mismatches, and 3 SFD timeouts), clean 1 of 200 (0.5%, a path mismatch). With a 4,096-pulse STS: wrong key 200 of 200 (200 and 0), counter 200 of 200 (200 and 0), early copy 199 of 200 (197, of them 108 path mismatches, and 2), clean 1 of 200 (0.5%, an STS quality error). At 20 dB over all 32 symbols with ``SFD_CFG`` 0x1028: wrong key 200 of 200 (157 and 43), early copy 200 of 200 (147 and 53), wrong key with 4,096 pulses 200 of 200 (141 and 59), clean 53 of 200 (3 STS quality, 50 earlier errors: 40 SFD timeouts, 9 preamble quality errors, 1 false SFD), clean with 4,096 pulses at 36 to 40 ppm 80 of 200 (2 and 78: 55 SFD timeouts, 22 preamble quality errors, 1 acquisition timeout). The RTL equals the model on every report. On the model alone (``dv/tb/run_case.py --model-only``), before the two-pass false-SFD test, the same sets gave clean 7 and 5 of 200 at the timing operating point
   * - ``sweep_sts_early_copy_strong_*``
     - ``make sweep-sts``
     - At pulse-to-noise ratios of 5 and 20, 50 frames per point, with the reset ``PATH_MULT`` of 3.0. Clean: 0 of 50 flagged at each ratio on one path and in multipath. Copies 3 m ahead: 50 and 50 of 50 flagged on one path, 50 and 49 of 50 in multipath. Copies 16 samples (4.80 m) ahead: 44 and 44 of 50 on one path, 49 and 46 of 50 in multipath. All 382 flagged frames end in the STS checks (77 STS quality, 305 path mismatch), none in an earlier error. The STS peak-to-noise ratio of the 600 frames has a median of 118 on one path and 92 in multipath, a 1st percentile of 14 and a 99th percentile at the saturated 256. The RTL equals the model on all 600 reports. The two cases took 215 s two at a time on this release (``make -f dv/tb/Makefile sweep-sts``)
   * - ``sweep_sts_early_copy_lead``
     - ``make measure-sts``
     - Copies 0.6 m (2.00 samples, the reset ``PATH_LIMIT``) ahead: 19 of 50 flagged (15 path mismatches, 4 STS quality), because the distance lands on either side of the limit. 0.9 m: 49 of 50 (44 path mismatches, 5 STS quality). 1.2 m: 50 of 50 (44 and 6). 1.5 m: 50 of 50 (44 and 6). The RTL equals the model on every report
   * - Every measurement
     - ``make -f dv/tb/Makefile measure``
     - 1,139 s for the 28 cases, six at a time, on a machine of 8 cores that also ran a layout and a ``ci`` set
   * - Every suite
     - ``make test``
     - 519 tests pass and the twelve listed ones fail, so the run passes. In ``.ci/run`` on this release the 15 suites took 16.2 minutes from a clean tree, two at a time

Unit testbenches
----------------

Four units have a testbench of their own, because their arithmetic or their event rules are easier to check exhaustively at the unit ports than through frames: the NCO in ``trn_fe`` (``dv/unit/nco``), the matched filter in ``trn_acq`` (``dv/unit/mf``), the CIR RAM pipeline in ``trn_pac`` (``dv/unit/cirram``) and the Viterbi decoder in ``trn_pld`` (``dv/unit/vit``). The NCO, matched filter and CIR RAM benches hold their own implementation of the unit specification and compare every output bit for bit. The Viterbi bench compares with the reference decoder of the C model. None takes an expected value from the RTL.

You run them with ``make -f dv/unit/mf/Makefile run`` and ``make -f dv/unit/cirram/Makefile run``, and both are listed in ``dv/suites.txt``. The build goes to ``build/unittb/``. Each run repeats the bench for the seeds in ``SEEDS`` (1, 2 and 3 by default), from random initial state (``+verilator+rand+reset+2``), and the CIR RAM bench also seeds the RAM models with ``+trn_ram_seed``. Test names end in the seed, for example ``unit_cirram_gain_s2``. A cycle watchdog ends a run that hangs with a ``FAIL`` line. A simulation takes a few seconds per seed, and the matched filter bench builds in well under a minute on an idle machine. The CIR RAM bench took 81 s to build (``make -f dv/unit/cirram/Makefile build``) on a lightly loaded machine before the preamble check tests were added, and 4.5 minutes with them while a layout ran in the background. Every cycle of a bench runs from one process, because Verilator copies a task into every place that calls it, and a bench that calls its checks from many places takes minutes to build. Add ``+trace`` to the CIR RAM simulation to print the decision of every coherent pass.

Front-end NCO
~~~~~~~~~~~~~

The bench ``dv/unit/nco`` drives ``trn_fe_nco`` alone. ``index_s3`` advances by 3 in every cycle, and ``active`` is formed from ``seq_start`` and ``seq_stop`` as in ``trn_fe``. Its reference applies the NCO rules of the front end specification sample by sample. The attempt start, ``acq_nco_load`` and every tracking update act at their own sample, and a load acts before an update on the same sample. A new load replaces a pending one, the attempt start included, four updates can wait and a fifth is dropped, at most one update acts in a cycle, ``seq_start`` cancels and ``seq_stop`` drops what is pending, and no event is taken outside an attempt. In every cycle the bench compares the top 16 phase bits on ``angle_s4``, the frequency word on ``freq_s4`` and the load mark on ``load_s4``, and ``fe_freq`` one cycle after each event. The specification does not fix the sample at which a pending event counts as taken, so wherever that decides the outcome, the stimulus keeps every event out of the window from 24 samples before to 48 samples after ``index_s3``. Each seed runs ``unit_nco_idle``, ``unit_nco_start_load``, ``unit_nco_update``, ``unit_nco_start_stop``, ``unit_nco_random`` (60,000 cycles with about 160 attempts, 850 loads and 830 updates), ``unit_nco_update_pair`` (two updates in one cycle, the second acting at lane 0 of the next) and ``unit_nco_load_before_start`` (loads in the cycles around the start sample, seven of which must replace the start). ``unit_nco_start_stop`` ends attempts that have waiting updates and a pending load by ``seq_stop``, by a new ``seq_start`` and by both in one cycle, and then sends events outside the attempt. You run it with ``make -f dv/unit/nco/Makefile run``.

Matched filter
~~~~~~~~~~~~~~

The bench drives ``fe_*`` with a continuous sample stream and ``seq_start`` and ``seq_stop`` with attempts. It keeps every sample by index and forms ``y[n]`` and ``mag[n]`` from the Matched filter and Pulse filter and magnitude rules of the acquisition specification for every lane of every cycle, with the pulse filter taken over its own expected outputs, zero before ``O``. Outputs before ``O = seq_arm_index + P`` and outputs while the unit is idle must be zero. ``acq_mf_index``, ``acq_mf_time`` and ``acq_mf_sync`` must follow the inputs by 6 cycles. The configuration changes in the cycle after ``seq_start``, when the unit starts to read it. Outside the detection tests ``pac_srch_valid`` is low and no detection, carrier or restart event may appear. The bound ``trn_acq_checker`` is compiled in when it exists, and a failing assertion stops the run with a ``FAIL`` line.

In the detection tests the bench takes the place of the accumulator. It returns one search sum for every output from ``O`` on and stops at ``acq_coh_start``. The sums are either synthetic, returned 4 cycles after their output was on ``acq_mag`` (4 to 29 cycles in ``unit_mf_detect_cycle``), or accumulated from the expected magnitudes by the Search rules of the accumulator specification and returned 4, 10 or 29 cycles after it, chosen per attempt. After ``acq_srch_restart`` the bench starts a new search at ``acq_srch_origin``, whose first pass returns the magnitudes themselves.

Its detector model follows the Detection rules of the acquisition specification, Candidates included. A confirmed crossing gives a candidate when none is under test, replaces the candidate under test when it lies more than ``TRN_ACQ_SPAN`` (16) positions from it both ways, and is left alone when it lies nearer. A crossing confirmed in the cycle of ``acq_detect`` or later gives nothing. A candidate is strong when ``Emax >= 4*M`` in the pass that found it, and weak otherwise. For each candidate the model forms the carrier estimate and the preamble test from its own samples, with ``W[D]`` and ``Wq`` exact, ``x[D]`` and ``xq`` from its own vectoring CORDIC, and ``TRN_ACQ_PRE_RATIO`` from ``trn_defs.vh``, which the restart test checks against the value 274 of the specification. The quarter products join the symbol products for ``N`` of 2 to 4 and stand alone for ``N = 1``. A strong candidate whose ``W`` is below 1,024 fails, and a weak candidate passes without a test. The following is checked for every candidate:

- ``acq_srch_restart`` comes 5 cycles after the returned element that ends the pass of the candidate, with ``acq_srch_origin = O_r``, with no detection or carrier event in its cycle, and at least 32 cycles before output ``O_r`` is on ``acq_mf_index``, which is the lead that the accumulator needs. The specification gives at least 70 cycles for sums returned 10 cycles after their output. In the run of seeds 1 to 3 the restarts came 76 to 333 cycles ahead of their origin with sums returned after 4 or 10 cycles, and down to 59 cycles with sums returned after 29.
- ``acq_testing`` is high from the cycle after the candidate to its last cycle under test, stays high through a replacement, and is low in every other cycle.
- A candidate that passes gives ``acq_detect`` with ``n_pk`` exactly one cycle before ``acq_cfo_done``, ``acq_nco_load`` and ``acq_coh_start``, which come together with the values of the Carrier estimate and NCO load rules and with ``acq_coh_strong`` equal to the strength of the candidate. A candidate that fails gives no event after its restart.
- After a restart the next event must belong to the candidate that the model finds when it takes no decision before the pass that starts at ``O_r``, numbers that pass 1 and applies the Gain steps rules.
- ``acq_detect`` comes after output ``t[N+1]`` is on ``acq_mf_i`` by the cycle count that the Latency and margins section gives for ``N`` and the lane of ``t[N+1]``: 33 for ``N = 1``, and 44, 65, 69 and 90 in lane 2 for ``N`` = 2, 3 and 4, 5 to 8, and 9 to 15, one less in lanes 0 and 1. A candidate that fails leaves test one cycle after that.
- ``acq_peak_index`` and ``acq_srch_origin`` hold their values between events, and the attempt has exactly one restart for every candidate of the model and as many detections as the model.

The bound ``trn_acq_checker`` checks the same rules from inside the unit. Among its assertions, ``a_restart_after_detect`` forbids a restart from ``acq_detect`` until the next ``seq_start``, and ``a_restart_in_attempt`` forbids one while the unit is idle or from a pass end returned before ``seq_start``. ``unit_mf_detect_cycle`` and ``unit_mf_stale_restart`` place crossings at the cycles where these rules decide.

Each frame attempt also checks that its stimulus reached its aim (for example two failed or replaced candidates in the STS attempts). Because a candidate on the STS or on noise passes the preamble test now and then, a frame attempt that misses its aim is run again with new random draws, and the third miss fails the test with a line that begins ``bench:``. The attempts with synthetic sums in ``unit_mf_preamble_test``, ``unit_mf_candidates``, ``unit_mf_detect_cycle`` and ``unit_mf_stale_restart`` are placed exactly and must reach their aim at once.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``unit_mf_idle``
     - Full-scale samples before any attempt
   * - ``unit_mf_s4``, ``unit_mf_s16``
     - ``L`` = 16, 31, 64 and 127 with ``S = 4``, and ``L`` = 16, 31 and 32 with ``S = 16``, each attempt started during the previous one. Random ternary codes, zero chips coded as 00 or 10, random bits above chip ``L-1``, random ``MAG_SHIFT``
   * - ``unit_mf_full_scale``
     - All +1, all -1 and alternating codes with samples of -128, -127 and +127, a transmitted code at 127, and ``MAG_SHIFT`` 0 so that the magnitude saturates
   * - ``unit_mf_random``
     - Random ``L`` and ``S``, random arm offsets and idle gaps
   * - ``unit_mf_reset``
     - Reset during an attempt, then ``seq_start`` in the first cycle after reset
   * - ``unit_mf_detect``
     - Ten attempts with synthetic sums returned four cycles after each output: noise, a cluster of strong sums held below the threshold, and a peak that grows from pass to pass, moves by up to two positions and has an equal twin in half of the attempts, with random ``k``, ``CONFIRM``, ``THR`` and ``N`` up to 6. After a restart the pattern starts again from the new origin. Half of the attempts get one or two gain tags, up or down, during search. The threshold table is read from its listing in the acquisition specification (``+spec=``). Eight attempts send a random pattern that repeats with the symbol under a carrier offset, and two send noise. The candidates of the pattern pass with ``N`` of 5 and 6. With ``N`` up to 4 the quarter products of a random pattern do not add in phase, so many of its candidates fail, as most candidates on noise do, and the search restarts
   * - ``unit_mf_tag_start``
     - Four attempts with synthetic sums and periodic samples. The second and fourth get one up step in the cycle after ``seq_start``, each after an attempt with another ``L`` or ``S`` (``L`` = 127 before 16, and ``L`` = 32 with ``S = 16`` before 16 to 40 with ``S = 4``), so that ``R`` must be formed with the configuration of the new attempt
   * - ``unit_mf_restart``
     - Eleven attempts with accumulated sums. Every sample carries triangular noise of 8 to 16 LSB per rail, each signal a carrier offset of up to 3.2e-4 turn per sample (320 kHz), and ``MAG_SHIFT`` is set for a mean noise magnitude of 400 to 800. The signals are a preamble of the attempt code with one pulse per chip and STS pulses of random sign every 16 samples. The attempts are two preambles (``N`` = 8, and 2 to 15 with ``S = 16``) that must be detected, two STS bursts of 40 symbols that must give at least two failed or replaced candidates and no detection, two STS bursts of 14 symbols followed 1,500 samples later by a preamble that must be detected after at least one failed or replaced candidate, noise alone with ``THR`` below 0.45, two STS bursts with one up step whose ``R`` lies within 2 samples of ``O_r`` or ``P - 1`` to ``P + 1`` samples after it, which must give at least two candidates, and two STS bursts whose first candidate is still under test when ``seq_start`` starts the next attempt or ``seq_stop`` ends it, after which no event of that attempt may appear. In every third seed the sample index wraps at 2^32 early in this test. The STS attempts use ``N`` = 9 to 15 and the noise attempt 8 to 15, so that few of their candidates pass. The two ended attempts use 4 to 9
   * - ``unit_mf_preamble_test``
     - Strong candidates on noise-free synthetic sums whose preamble test is set close to its limit of 0.650. Four attempts with ``N = 2`` have equal sums in quarters 3 and 2, scaled by ``1 + r`` and ``1 - r`` on alternate captures, two with ``N = 1`` have quarter 2 at a fixed multiple of quarter 3, and two with ``N = 5`` send a random pattern whose symbols alternate by ``1 + r`` and ``1 - r``. Each aims at a ratio of 0.645 to 0.654. In the run of seeds 1 to 3 the first candidates of these 24 attempts had ratios of 0.645 to 0.656, exactly the aimed ratio with ``N`` of 1 and 2, and 12 of them failed. Three attempts with ``N = 2`` put single pulses on the quarter taps so that ``W`` is exactly 1,023, 1,024 and 0. The first and third candidates must fail and restart the search, and the second must pass. The bench checks that the first candidate of each of the three has the sum it aims at. Last come a preamble with ``N = 1``, which must be detected, and an STS burst with ``N = 1``, which must give at least one candidate that fails its quarter test
   * - ``unit_mf_candidates``
     - Six attempts with synthetic sums. In two (``S`` = 4 and 16, ``N = 15``) the peak jumps by ``P/2`` after the first candidate, so that a far crossing is confirmed while that candidate is under test and must replace it. In two more on noise samples (``N = 15``) the restarted search confirms again near the candidate under test, which must be left alone, and a later candidate must be taken with the confirmations kept through the test before it. In the last two ``THR`` is 0.5 and the peak rises slowly, so that the candidate is weak and must pass without a test (``N`` up to 6 with ``S = 4``, ``N = 1`` with ``S = 16``)
   * - ``unit_mf_detect_cycle``
     - Four attempts with synthetic sums, ``P`` a multiple of 3 and ``N`` of 8 to 15, whose peak jumps by ``P/2`` after the first candidate. The bench chooses the position, the restarted pass and the return lag of the sums so that the far crossing is confirmed in the cycle of ``acq_detect`` in two attempts, where it must give no candidate and no restart and the detection stands, and in the cycle before it in the other two, where it must replace the candidate
   * - ``unit_mf_stale_restart``
     - Eight attempts with synthetic sums that end on their first confirmed crossing, four by ``seq_stop`` and four by ``seq_start``, 0 to 3 cycles before the cycle of its candidate. After ``seq_stop`` neither ``acq_srch_restart`` nor ``acq_testing`` may follow. After ``seq_start`` the new attempt runs over the same crossing with the same settings and must give only the candidates and restarts of its own search
   * - ``unit_mf_edges``
     - The cycle after every ``seq_start`` and ``seq_stop`` of the run, collected from the tests above

Every attempt runs random samples, a transmitted code, extreme values, single pulses on one lane and sparse samples.

CIR RAM pipeline
~~~~~~~~~~~~~~~~

The bench acts as the acquisition unit. It presents three matched filter outputs and magnitudes per cycle with their index and time base, sends ``acq_srch_restart``, ``acq_coh_start``, gain tags, slips and read requests, and plants bit errors with ``inject_flip``. Its model follows the accumulator specification output by output: search sums with the leak shift, the search origin and its restarts, coherent passes with the pending scale, the pending slip and saturation, the symbol metric with exact 128-bit division, commit and discard, the peak tap (``P/4`` until ``N`` reaches 4), tracking, freeze, SFD detection and rejection, the preamble check, the two test passes, the rescale pass, and the contents of both RAM sets. Every returned search sum is checked to arrive exactly 10 cycles after its output, and every event within 20 cycles of the end of its pass. A restart is sent a chosen number of cycles ahead of its origin output, never fewer than 32, and its origin is always ``O + m*P``, so the model expects pass 0 from that output on and the old passes before it. The model takes a restart only while the attempt is in search, that is after ``seq_start`` and before an ``acq_coh_start`` that is taken, and ``seq_start``, ``seq_stop`` and reset drop a restart whose origin has not yet been reached. Committed CIRs are read back through both read ports. The configuration ports are scrambled after ``seq_start``, because the unit must keep its own copy. Coherent passes carry a channel of one strong path with a few echoes times a symbol of +1, -1 or 0, plus noise, and the channel moves by one sample with every slip. A pass can also take a random sign for every output, which stands for an STS or a payload that does not repeat.

The bench drives ``acq_coh_strong`` with random values outside the cycles of ``acq_coh_start``, which the unit must ignore. For every detection the model applies the negative rule of the preamble check to its own pass history: at the end of pass ``j >= A`` that does not declare the SFD it expects ``TRN_ERR_SFD_TIMEOUT`` when pass ``j - A`` is not erased and entered the history with ``d = -1``, with ``A`` taken from the pattern. After a strong detection (``acq_coh_strong`` high at coherent start) it also counts the passes that are not erased and are neither level nor wait passes, and expects the error at the end of the counted pass that brings the count to ``2 * N_sfd`` when that pass has not declared the SFD and fewer than ``N_sfd`` passes are committed. The error comes with the latency of any other result of a pass. The count is cleared at coherent start. A pass that reads an uncorrectable word gives no result, so neither rule sees it. The test passes after the SFD are not counted either, because the SFD timeout no longer applies once the SFD is declared. The specification does not say this in so many words, and the RTL agrees with this reading (``unit_cirram_check_sfd``). Each test of the check also runs two passes past the outcome and expects exactly one ``pac_error`` and no other event in that time.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``unit_cirram_search``
     - Search from the first cycle after reset, new attempts with new ``P`` and ``k`` (0 taken as 1), random magnitudes
   * - ``unit_cirram_search_ceiling``
     - 1,200 passes of full-scale magnitudes with ``k = 7``
   * - ``unit_cirram_clean_*``
     - Preamble, SFD and gap for five values of ``L`` and ``S``, two with the strongest path away from ``P/4``, then the whole CIR through the first-path port and random taps through the window port
   * - ``unit_cirram_gain``
     - A step down after five passes, two steps up 1.2 symbols apart, a step in the last search symbol before the origin, and a step in each test pass, which needs the rescale pass
   * - ``unit_cirram_outcomes``
     - SFD timeout, false SFD, false SFD with the second test pass erased, one preamble symbol after the SFD that passes one test pass but not the sum of two (``FALSE`` = 200), rejected candidates on every pass up to the timeout pass, and a second ``acq_coh_start`` that must be ignored
   * - ``unit_cirram_random``
     - Eight attempts with random ``L``, ``S``, SFD length and pattern, thresholds, noise, peak position and symbol sequences, and in some of them up to three slips and a gain step. One detection in three is weak
   * - ``unit_cirram_saturation``
     - Two rounds of the largest pending scale, so that the taps saturate, ending in an SFD timeout and a window readout
   * - ``unit_cirram_slips``
     - A late slip and two early slips in the preamble, and an uncorrectable word at tap 0 of the pass that commits the first early slip, which the next pass must take from the pipeline and not read
   * - ``unit_cirram_slip_rescale``
     - An early slip still pending at the SFD, applied by the rescale pass
   * - ``unit_cirram_ram_single``
     - Single-bit errors in a search word, in a committed word during accumulation and at both read ports, with the count of ``pac_corrected``
   * - ``unit_cirram_ram_double``
     - Double-bit errors in accumulation and in search (``TRN_ERR_RAM``), at the window port (``pac_win_error`` only) and at the first-path port after ``pac_done`` (``pac_rd_error`` and ``TRN_ERR_RAM``), with window reads of the committed CIR after the error
   * - ``unit_cirram_ram_double_late``
     - A double-bit error in tap ``P - 6`` of a coherent pass, which must not commit
   * - ``unit_cirram_hold``
     - A search with ``seq_cir_hold`` set, an ignored ``acq_coh_start``, and the held CIR read during and after it
   * - ``unit_cirram_stop``, ``unit_cirram_reset``
     - ``seq_stop`` and reset in mid accumulation, then a full attempt
   * - ``unit_cirram_read_after_done``
     - The first first-path read after every ``pac_done``, which must take exactly 3 cycles
   * - ``unit_cirram_restart_search``
     - Six attempts with random ``L``, ``S`` and ``k``, each with one to four restarts 32 to ``32 + P/3`` cycles ahead (the first exactly 32), origins in every lane of a cycle (checked), and some origins one pass after the previous one, so that no pass reads
   * - ``unit_cirram_restart_coherent``
     - Coherent start after one restart and after two restarts (with a gain step in accumulation), each to ``pac_done`` and a readback, and a restart whose origin comes after ``acq_coh_start``, which must not act
   * - ``unit_cirram_restart_ignored``
     - Restarts in accumulation, one on the search grid and one on a coherent pass start, and after ``pac_done``, which must change no sum, outcome or set
   * - ``unit_cirram_restart_rearm``
     - A restart whose origin falls in the search of the next attempt, which starts before that origin with ``seq_start`` alone, after ``seq_stop`` or after a reset, and a restart while idle with its origin in the next search
   * - ``unit_cirram_restart_hold``
     - Two restarts in a search with ``seq_cir_hold`` set, after an ignored ``acq_coh_start``, with window reads of the held CIR during the search and a readback after it
   * - ``unit_cirram_restart_ram``
     - A double-bit and a single-bit error in words that pass 0 of a new origin overwrites (no ``pac_error``, no ``pac_corrected``), a double-bit error that its pass 1 reads, and one that an old pass reads between the restart and its origin (both ``TRN_ERR_RAM``)
   * - ``unit_cirram_restart_random``
     - Six attempts drawn as in ``unit_cirram_random``, each with one or two restarts at random leads before the coherent start. In half of them the coherent start follows the last restart as soon as it is sent, before or after its origin, as it does when the candidate of that restart passes its test
   * - ``unit_cirram_check_random``
     - Ten attempts drawn as in ``unit_cirram_random``, where passes 1 and 2 take +1, -1, an empty symbol or a random sign for every output, and half of the attempts have five metric taps of comparable size, so that passes of -1 and empty passes meet slips, gain tags and level passes. Half of the detections are weak
   * - ``unit_cirram_check_sts``
     - Eight attempts with random ``L``, ``S``, ``PLUS`` (64 to 200) and ``TIMEOUT`` (16 to 24, after pass 15), a reference pass and then a random sign for every output on five metric taps of comparable size, some with a gain tag. The first attempt has -1 symbols on passes 1 and 2 and must end at pass 8 by the negative rule (``A`` = 7). At least two of the eight must be ended by the preamble check
   * - ``unit_cirram_check_commit``
     - The negative rule with the reset pattern (``A`` = 7), where a -1 on pass 3 ends the attempt at pass 10, and with a 16-symbol pattern (``A`` = 15), where a -1 on pass 2 ends it at pass 17. Then an attempt of -1 passes that is stopped at pass 4, and a new attempt with a frame, whose early passes meet those -1 passes in the SFD history and must reach ``pac_done``
   * - ``unit_cirram_check_erased``
     - One tag that erases passes 1 and 2 of -1 symbols before a frame, which must reach ``pac_done``. Five tags that erase passes 1 to 10 while ``N = 1``, so that pass 15 holds six commits. With a frame after them the attempt must reach ``pac_done`` with its SFD at pass 27, and with empty passes after them the commit rule must end it at pass 25, the sixteenth counted pass
   * - ``unit_cirram_check_level``
     - Pass 1 erased while ``N = 1`` and a level pass of -1 on pass 2, which the negative rule must take as ``d = -1`` and end the attempt at pass 9. Then a 10 dB level drop with a gain tag at the start of pass 1, a level pass and a wait pass of +1 and empty passes, which the commit rule must end at pass 18
   * - ``unit_cirram_check_sfd``
     - Passes 1 to 5 erased one by one and empty passes 6 and 7 with the pattern +1 followed by seven empty symbols (``A`` = 6), which must reach ``pac_done`` with the SFD at pass 7. With -1 as the last value, ``MISMATCH_MAX`` = 0 and a -1 on pass 7, that pass is a rejected candidate and its -1 ends the attempt at pass 13 by the negative rule, with two ``pac_reject`` pulses. A frame with the reset pattern, whose first empty symbol lies ``A`` passes before the SFD pass, must reach ``pac_done``
   * - ``unit_cirram_check_ram``
     - A -1 on pass 1, then an uncorrectable committed word that pass 5 reads, in tap ``P - 6`` or a random tap of its second half, which must end the attempt with ``TRN_ERR_RAM`` alone
   * - ``unit_cirram_check_timeout``
     - ``TIMEOUT`` of 0, 1 and 2 with -1 symbols after the reference pass, ``TIMEOUT`` = 6 with passes 1 to 6 of -1 erased by three tags, which the timeout counts and the check does not, and ``TIMEOUT`` = 8 on the pass at which the negative rule also ends the attempt
   * - ``unit_cirram_check_weak``
     - Weak detections, which the preamble check leaves alone. Two passes of -1 after the reference pass, which must run to a ``TIMEOUT`` of 12. Four attempts of random-sign passes, as on an STS, with ``TIMEOUT`` of 6 to 12, which the commit rule must never end and at least one of which must end in the SFD timeout. Empty passes that run to a ``TIMEOUT`` of 20. A strong attempt stopped early and then a weak one that holds two commits at pass 15 and must reach ``pac_done``, and a strong attempt after it, with a weak second ``acq_coh_start`` that must be ignored, which the commit rule must end at pass 15
   * - ``unit_cirram_check_slow``
     - The commit rule with an 8-symbol SFD. Seven committed passes at the end of pass 15 end the attempt there, with ``TIMEOUT`` 60 and with ``TIMEOUT`` 15. A commit in pass 15 that brings ``N`` to 8 lets the attempt run on to ``pac_done`` with its SFD at pass 26, and an SFD declared at pass 15 with four committed passes reaches ``pac_done``. With a 16-symbol SFD and passes 5 and 6 erased by one gain tag, the 32nd counted pass is pass 33, where 14 committed passes end the attempt. The same passes with commits on passes 32 and 33 must run on to a ``TIMEOUT`` of 40
   * - ``unit_cirram_checker``, ``unit_cirram_checker_live``, ``unit_cirram_assertions``
     - The bound ``trn_pac_checker`` sees the pipeline at full load, fires on a forced bank clash, and stays silent in the normal runs

Note that a search sum can never reach the limit of ``2^28 - 1``. With magnitudes below ``2^20`` and ``k`` of at least 1, a sum stays at or below ``(2^20 - 1) * 2^k + 2^k - 1``, which is ``2^27 - 1`` for ``k = 7``. The ceiling test therefore shows that the sums approach ``2^27 - 1`` without setting the saturation flag. Coherent taps reach saturation through the pending scale instead.

Viterbi decoder
~~~~~~~~~~~~~~~

The bench drives ``trn_pld_vit`` with soft pairs that ``dv/unit/vit/gen_pairs.py`` draws for each seed, hands the same pairs to the reference decoder of the model over DPI, and compares every released bit, its count and ``vit_bit_last``. The soft values come from the combiner rule of the payload specification: eight fingers of a random channel as 8-bit weights, 8-bit samples in complex noise at a given Eb/N0, the exact sum over 1, 2, 4, 8 or 16 pulses and the soft-bit shift with ``SOFT_SHIFT`` 3. Pairs are 8 to 14 cycles apart at random, and the bench keeps handing them over until the last bit has left. It also checks that the first bit of every regular block comes a constant number of cycles after the pair of its traceback step, that a block leaves in consecutive cycles, that the last bit comes within 6 + 119 cycles of the last pair, the end step or the last block bit, whichever is latest, and that no bit leaves after ``vit_stop``. Every start has ``vit_stop`` in the same cycle on odd lengths, which the start must win. The bound ``trn_pld_vit_checker`` is compiled in. You run it with ``make -f dv/unit/vit/Makefile run``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``unit_vit_lengths``
     - Every payload length from 0 to 127 on seed 1 and 48 random lengths on the others, random burst length and Eb/N0, the end step at the start, one cycle after the length octet left the decoder, or in the cycle before the pair of step 79
   * - ``unit_vit_noise``, ``unit_vit_bursts``
     - Each Eb/N0 of 0, 2, 4 and 6 dB with each burst length, and 127 octets at 3 dB with each burst length
   * - ``unit_vit_clean``
     - Clean payloads of 0, 1, 4 to 7, 126 and 127 octets, which must also decode to the octets sent
   * - ``unit_vit_late_end``, ``unit_vit_early_end``
     - Lengths around the first regular block after block 0 (``E`` near 79) with the end step in the cycle before the pair of step 79 and at the start
   * - ``unit_vit_spacing``
     - Pairs exactly 8 cycles apart
   * - ``unit_vit_stop``, ``unit_vit_restart``, ``unit_vit_reset``
     - ``vit_stop`` before the first block, during it, in mid-payload and past a short payload, with pairs and an end step after it that must be ignored, a ``vit_start`` during a decode, and a reset during a decode followed by a start in the first cycle after it. The bits released before the stop must equal the reference, and the next decode must be exact

Unit results
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bench
     - Result with seeds 1, 2 and 3
   * - Front-end NCO
     - 7 tests per seed in ``make -f dv/unit/nco/Makefile run``, all pass, in 15 to 18 s on seeds 1 to 3 with a build of about 20 s
   * - Matched filter
     - 42 tests in ``make -f dv/unit/mf/Makefile run``, all pass. An earlier version of the bench, before the candidate rules, also passed on seeds 4 to 6
   * - CIR RAM pipeline
     - 118 tests in ``make -f dv/unit/cirram/Makefile run``, all pass. An earlier version of the bench, before the weak detections and the second rule of the preamble check, also passed on seeds 4 to 12, and over seeds 1 to 12 the pipeline took 63 late and 80 early slips and ran 27 rescale passes with every tap exact
   * - Viterbi decoder
     - 30 tests, all pass, 446 decodes bit-exact with the reference decoder. The first bit of a regular block comes 72 cycles after the pair of its traceback step in every decode, and the last bit at most 123 cycles after the final traceback can start. At 0, 2, 4 and 6 dB Eb/N0 about 22%, 2%, 0.01% and none of the decoded bits differ from the bits sent

Earlier versions of the RTL failed these tests in seven ways: late zeroing after ``seq_stop``, the rescale pass with a gain scale, a torn CIR after an SFD timeout, a slow first read after ``pac_done``, a missing ``pac_reject`` on the timeout pass, the commit of a pass that read an uncorrectable word at its end, and a checker assertion that forbade the RAM error after ``pac_done``. The tests in the tables above cover each of them.

The matched filter bench checks the quarter sums only through the carrier word and the outcome of the preamble test. The detection test uses clean synthetic sums, so it shows the arithmetic of the detector and not its performance, which the top-level measurements give.

Coverage
--------

Every simulator that ``make test`` builds counts Verilator line and branch coverage of the RTL (``--coverage-line``, toggle coverage off): the top-level and two-chain testbenches and the unit testbenches. ``dv/tb/coverage.vlt`` switches coverage off in the testbench, the checkers and the model interface, so that only the files under ``rtl/`` have coverage points. Each run writes its own data file: ``coverage.dat`` in the case folder under ``build/tb/cases`` or ``build/tbdual/cases``, and ``coverage_sN.dat`` beside the unit testbench for seed ``N``. The instrumented simulators are the ones the tests use, so no test is run twice. You build without coverage with ``COVERAGE=0``, for example ``make -f dv/tb/Makefile ci COVERAGE=0``.

You read the figures with ``make coverage`` after ``make test``. It runs ``scripts/coverage_report.py`` as a suite of ``dv/run_tests.sh``. The script takes every data file that is newer than the simulator that wrote it, merges them with ``verilator_coverage --write`` into ``build/coverage/merged.dat``, and has ``verilator_coverage --annotate`` write a copy of every RTL file into ``build/coverage/annotate``, where a line that holds an uncovered point starts with ``%``. It lists every uncovered point with its file, line and source text in ``build/coverage/missed.txt``.

Verilator places a line point on every block of statements (a procedural block, an arm of an ``if`` or ``case``, a function body) and a branch point on every arm of an ``if``, ``case`` or ``?:``. Continuous assignments carry no point. A point counts as covered when any instance of its module reached it in any run. The points are grouped into units by folder: ``rtl/fe``, ``rtl/acq``, ``rtl/pac``, ``rtl/sts``, ``rtl/fpt``, ``rtl/pld``, ``rtl/seq`` and ``rtl/common``, with ``rtl/trn_rx.v`` as unit ``top``. ``trn_rx.v`` holds only instances and assignments, so ``top`` has no point and passes with a note.

The target is 90% of the line points and 90% of the branch points of every unit and of the whole RTL. The script prints a table of both figures per unit and one result line per unit, ``PASS coverage_fe`` or ``FAIL coverage_fe`` with the figures under the target, and ``coverage_total`` for the whole RTL. A unit under the target is a missed target: it is listed in ``dv/known_failures.txt`` with its figures, so that ``make coverage`` reports it and passes. ``make coverage`` fails when a simulator or its data files are missing, when a line of the merged data cannot be parsed or holds another kind of point, when ``verilator_coverage`` fails, when an RTL file with an ``always`` block has no point, and when an exclusion matches no point or has no reason.

Exclusions
~~~~~~~~~~

``dv/coverage_waivers.txt`` holds every exclusion, one source line per entry: the file, the text of the line as it stands (without leading and trailing blanks), and the reason after a ``#``. Every point on a line with that text in that file is left out. An exclusion names the text rather than the line number, so that it stays in place when lines move, and it fails the target when its text is gone.

The file holds two kinds of exclusion. Constant functions (the tree sizing of ``trn_acq_csa_tree.v`` and the branch codes of ``trn_pld_vit_metric.v``) are evaluated when the design is elaborated and never run. Default arms of ``case`` statements are excluded where the listed items cover every value of the selector (the AES S-box and the report word multiplexer) or every state that a reset flop can reach (the report writer). A default arm that some input or state can reach is never excluded.

Cost of the instrumented build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Line coverage makes a simulation slower, because every block increments a counter. On five cases of the ``ci`` set (``clean_l31_s4``, ``sts_clean``, ``pld_lengths``, ``one_sample_short`` and ``abort_edges``), the instrumented top-level simulator took 1.19 to 1.68 times the CPU time of the simulator built with ``COVERAGE=0``, measured on the same stimulus and script. The generation and judgement of a case in Python are not affected. One instrumented build is still cheaper than a second build and a second run of every case. The coverage set-up is one C++ function of some 20,000 calls, which ``gcc -O1`` takes over a quarter of an hour to compile, so ``dv/tb/Makefile`` compiles the code that runs once without optimization (``OPT_SLOW``) and the rest at ``-O1``. A build of the top-level testbench then took 218 s with coverage and 187 s without it on the same shared machine.

Results
~~~~~~~

``make coverage`` gave these figures in ``.ci/run`` on this release, after one ``make test`` of every suite (the ``ci`` set, the measurements, the two-chain cases and the unit testbenches) on an otherwise idle machine of 8 cores.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - fe
     - 166 of 172, 96.5%
     - 201 of 206, 97.6%
   * - acq
     - 673 of 674, 99.9%
     - 208 of 212, 98.1%
   * - pac
     - 227 of 230, 98.7%
     - 354 of 370, 95.7%
   * - sts
     - 375 of 375, 100.0%
     - 109 of 112, 97.3%
   * - fpt
     - 140 of 141, 99.3%
     - 188 of 190, 98.9%
   * - pld
     - 157 of 157, 100.0%
     - 219 of 220, 99.5%
   * - seq
     - 203 of 203, 100.0%
     - 155 of 158, 98.1%
   * - common
     - 20 of 20, 100.0%
     - 37 of 38, 97.4%
   * - top
     - 5 of 5, 100.0%
     - 4 of 4, 100.0%
   * - Total
     - 1,966 of 1,977, 99.4%
     - 1,475 of 1,510, 97.7%

Every unit meets the 90% target, with 12 points excluded. The 46 points left uncovered include codes of 8 chips or fewer in the period width of ``trn_fe.v``, the clamping of ``DC_SHIFT`` values outside its range in ``trn_fe_dc_rail.v``, the saturation arms of the pass counter, the slip count and the STS accumulator, and a slip queue push while a slip is popped in ``trn_pac_slipq.v``.

Formal proofs
-------------

You run the proofs with ``make formal``. Each proof is a SymbiYosys job in ``dv/formal``, with a wrapper module that leaves the inputs of one unit free, constrains them by the rules that the unit relies on, and states the properties as immediate assertions. Every proof runs on the RTL at its full size. A ``prove`` task passes only when the property holds on every input sequence from reset: with ``smtbmc`` it is k-induction of the stated depth, and it passes only when both the base case and the induction step pass, and with ``abc pdr`` it is property-directed reachability, which needs no depth. No prove task is a bounded check. A ``cover`` task shows that the situations the properties speak about can be reached under the constraints, so that no property holds only because its trigger cannot occur. A task that fails, stays undecided or runs past 600 s fails the target, and its log is kept in ``build/formal``. ``.ci/run`` runs ``make formal`` after ``make elab``. The covers of ``trn_seq`` and ``trn_seq_writer`` use the Boolector solver, so ``boolector`` must be on ``PATH`` next to ``yices-smt2``.

The wrappers also assert how the internal registers follow the words, packets or schedules they track, for example the FIFO slot that holds a tagged word, the index of the word that the writer sends next, or the wait count of an APB window read. These are invariants that let the induction close at a small depth, and they are not part of the unit specifications. Wherever the unit specification states a time or a bound, the wrapper counts it from the ports or from the events the specification names.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and constraints
     - Properties
     - Method
   * - ``trn_seq``
     - The whole sequencer ``trn_seq`` with every input free, reset included. The APB port is driven by an APB4 host (``penable`` only in the cycle after a setup phase or during a wait, address, direction, data and strobes held from the setup phase to ``pready``). The accumulator and the sequence unit answer a window request at most 6 cycles after it is raised (the accumulator specification, Read ports, and the sequence unit specification, Read ports). Every other unit event is free, in any state and in any cycle
     - One report per attempt: ``seq_start`` never comes while an attempt is open or a report is still being written, every ``seq_stop`` closes an open attempt and hands over one report, every word written into the FIFO belongs to the report being written, and the last word of a packet is the only one with ``m_axis_tlast``. A pending re-arm arms the receiver at most 26 cycles after the outcome cycle, or at most 25 cycles after the first cycle in which the writer found room, and at most 9 cycles after the last word of its report. An abort reaches ``IDLE`` 2 cycles after its write. APB: ``pslverr`` only with ``pready``, ``prdata`` zero without ``pready``, ``pready`` only in an access phase, no wait state for any transfer but a served window read, and at most 7 wait states for those. AXI4-Stream: ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep`` and ``m_axis_tlast`` hold while ``m_axis_tvalid`` is high and ``m_axis_tready`` low, and the ports are quiet in reset. Windows: a window request is raised only from a launch in which no attempt runs or the CIR is held, the 16-wait-state time-out is never taken, and no window read is launched while a request of the same window is outstanding. ``seq_cir_hold`` rises only with the ``seq_stop`` of an attempt that saw ``pac_done``, and while it is high the attempt never leaves ``SEARCH``. A write into the output FIFO always finds room
     - Prove, k-induction of depth 8. Cover of a re-arm, of an abort that reaches ``IDLE``, of a window read with 7 wait states, of a window read during a held search, of a stalled last word and of a complete report, depth 30, with the host restricted to ``CTRL`` and the two window bases to keep the traces short
   * - ``trn_seq_writer``
     - The report writer ``trn_seq_writer`` with the output FIFO ``trn_seq_fifo`` behind it, free reports of any octet count, free report and payload words and a free ``m_axis_tready``. A report is handed over only while the writer is idle, as the state machine does
     - A word is pushed only while the FIFO holds fewer than 96, so the room rule that ``trn_seq_fifo`` assumes is proved. The packet is ``16 + ceil(n/4)`` words, written in consecutive cycles from the cycle after the hand-off when the FIFO has room for the whole packet, or from the cycle after the first cycle with room. Report word ``k`` comes from word index ``k``, payload word ``k`` is read at ``seq_pld_rd_addr = k`` one cycle ahead, octets past ``n`` read zero with their ``m_axis_tkeep`` bits low, ``push_last`` and ``writer_done`` come with the last word only, and ``STATUS.WRITER_BUSY`` and ``STATUS.FIFO_WAIT`` follow the packet
     - Prove, k-induction of depth 4. Cover of a writer that waits until room appears, of the longest packet and of a last word with one octet, depth 72
   * - ``trn_seq_fifo``
     - ``trn_seq_fifo`` at its full size of 96 words, with free pushes, data and ``m_axis_tready``, and a push only while ``STATUS.FIFO_WORDS`` is below 96 (the room rule, proved on the writer by ``trn_seq_writer``)
     - ``FIFO_WORDS`` equals the words written minus the words accepted and never exceeds 96, no word is written into a full memory, and two tagged words, the second written after the first, leave in the order written with the data, keep and last bits they were written with
     - Prove, k-induction of depth 4. Cover of a full FIFO and of the second tagged word leaving, depth 110
   * - ``trn_seq_fsm_abort``
     - The state machine ``trn_seq_fsm`` with every input free
     - After a write of ``CTRL.ABORT`` in a running state in cycle ``A``, the state is ``REPORT`` in ``A+1`` and ``IDLE`` in ``A+2``, well within the bound of 16 cycles
     - Prove, k-induction of depth 4. Cover of an abort that reaches ``IDLE``, depth 8
   * - ``trn_secded``
     - ``trn_secded_enc`` feeding ``trn_secded_dec``, with free 56-bit data and none, one or two flipped bits among the 63 code bits, at any positions
     - A clean word and every single-bit error come out with the data encoded, a clean word with no flag, a single-bit error with ``single_error`` alone, and every double-bit error with ``double_error`` alone
     - Prove, property-directed reachability (complete). Cover of a clean word, a corrected data bit, a corrected parity bit and a double error, depth 4
   * - ``trn_pac_leak``
     - The tap update ``trn_pac_lane`` of the accumulator with free magnitudes, leak shifts held through the attempt, and a search sum read back at unit scale with a zero quadrature field and at most ``2^(20+k) - 1`` for leak shift ``k``
     - Every search update writes exactly ``E - (E >> k) + mag`` and sets no saturation, the first search pass writes ``mag`` exactly, and the updated sum stays at or below ``2^(20+k) - 1``
     - Prove, k-induction of depth 4. Cover of the largest sum ``2^27 - 1`` at leak shift 7, depth 6
   * - ``trn_pac_ports``
     - The CIR read ports ``trn_pac_ports`` of the accumulator with free bank use of the pipeline, free bank data and flags, and free first-path, payload and window requests, each held with its tap until its valid pulse. Every bank is left free by the pipeline at least once in any four cycles (the accumulator specification, Read ports)
     - At most one reader is taken per cycle, a first-path or payload read only when the pipeline uses no bank and a window read only on its own free bank, every port read addresses the set the ports own, each valid pulse comes exactly 3 cycles after its read was taken and alone in its cycle, and the window data come from the bank that was read. A window request raised while no first-path or payload request is up gets its valid pulse at most 6 cycles later, which is the latency that ``trn_seq`` assumes
     - Prove, k-induction of depth 6. Cover of a window read answered 6 cycles after its request, of a window read beside a first-path read and of a payload read, depth 12
   * - ``trn_pac_hold``
     - The whole accumulator ``trn_pac`` with every input free but these rules of the sequencer and the front end: ``seq_start`` only with no attempt open and at least 18 cycles after ``seq_stop``, ``seq_stop`` only in an attempt, ``seq_cir_hold`` rising only with the ``seq_stop`` of an attempt that saw ``pac_done`` (proved by ``trn_seq``), the configuration held between arms and inside the frame format, and ``acq_mf_index`` advancing by 3 per cycle. The RAM wrapper is replaced by one that returns any word, so the proof holds for every RAM content and every bit error
     - While ``seq_cir_hold`` is high, the unit stays in search or idle, runs no coherent, test or rescale pass and holds no pass record, the committed set does not change, and every lane it issues writes the other set, so a held CIR is never written by a lane issued while it is held
     - Prove, k-induction of depth 6. Cover of a later attempt that searches and issues lanes while the CIR is held, depth 40, with the hold allowed at any ``seq_stop`` and the gap between attempts shortened to 2 cycles to keep the trace short
   * - ``trn_pld_vit_trace``
     - The traceback engine ``trn_pld_vit_trace`` with free survivor words, started only when it is idle, with ``R`` reads and ``B`` bits as the decoder gives them: ``R = 63`` and ``B = 16`` for a block, ``R`` from 13 to 61 and ``B = R - 5`` for the final traceback
     - Counted from the start cycle, reads are made in cycles 1 to ``R`` at addresses that step down by one from the start step, bits leave in consecutive cycles ``R + 3`` to ``R + B + 2``, ``vit_bit_last`` comes with the last bit of the final traceback only, and the engine is busy exactly until cycle ``R + B + 1``. The first bit of a block therefore leaves 66 cycles after its start, the engine is busy 80 cycles per block, and the last bit leaves at most 119 cycles after the final traceback starts
     - Prove, k-induction of depth 4. Cover of a block and of the longest final traceback reading, and of the shortest one to its last bit, depth 26

Three proofs together give the rule that every armed attempt yields exactly one report. ``trn_seq`` shows that each attempt is closed by one ``seq_stop`` and that each ``seq_stop`` hands the writer one report, which it finishes before the next attempt can start. ``trn_seq_writer`` shows that each report becomes one packet of the right size with one last word, written only into room. ``trn_seq_fifo`` shows that the FIFO passes every word to the stream once, in order and unchanged, under any ``m_axis_tready`` pattern. Only a reset loses a report, as the interface specification states.

The re-arm bound of 26 cycles is the 18 cycles of the sequencer specification (Re-arm) and 8 cycles for a window read that the host launches just before the arm, its launch cycle and at most 7 wait states. A re-arm therefore meets the 64-cycle target from the outcome whenever the FIFO has room for the report, and otherwise from the first cycle in which room appears. A word leaves the FIFO at least 2 cycles after it is written, so the re-arm comes no later than 7 cycles after the last word of the report is accepted on the stream. The wait for room itself depends on the host, which can hold ``m_axis_tready`` low for ever, so no proof can bound it.

The window time-out and the check against a launch while a request is outstanding can be reached only when the accumulator or the sequence unit breaks its read latency, so the RTL keeps them as a guard (see the sequencer specification, Window reads). The accumulator's latency of 6 cycles is proved by ``trn_pac_ports`` from the rule of its specification that the pipeline frees every bank at least once in four cycles, a rule that no proof covers and that ``a_win_latency`` of ``trn_pac_checker`` checks in simulation through its result. The sequence unit's latency is taken from its specification. ``trn_pac_leak`` shows that a search left running never saturates, where plain sums would after about 62 ms (see the design review). The stored sum starts from one magnitude below ``2^20`` and each update keeps it below ``2^(20+k)``, so by induction over the passes every search sum stays below ``2^27`` for any search length, and the minimum with ``2^28 - 1`` is never taken. This step relies on the CIR RAM returning the word written, which the SEC-DED proof and the RAM model bench cover.

The properties and constraints of these proofs are also concurrent assertions in the bound checkers, which run in Verilator wherever the unit is simulated.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - One report per attempt, packets only for a due report, one last word
     - ``a_proof_start_closed``, ``a_proof_stop_open``, ``a_proof_push_due``, ``a_proof_done_last``, ``a_proof_running_open`` in ``trn_seq_proof_checker``, and ``a_one_report_open``, ``a_outcome_once``, ``a_report_one_cycle`` in ``trn_seq_checker``
   * - Re-arm within 26 and 64 cycles of the outcome or of room, and within 9 cycles of the last word
     - ``a_proof_rearm_tight``, ``a_proof_rearm_bound``, ``a_proof_rearm_after_last`` in ``trn_seq_proof_checker``
   * - Abort to ``REPORT`` and ``IDLE``, and the 16-cycle bound
     - ``a_outcome_once``, ``a_report_one_cycle``, ``a_abort_bound`` in ``trn_seq_checker``
   * - APB launch, no wait state for register transfers, at most 7 for window reads, ``pslverr`` only with ``pready``, quiet ``prdata``
     - ``a_proof_apb_launch``, ``a_proof_apb_no_wait``, ``a_proof_apb_window_waits`` in ``trn_seq_proof_checker``, and ``a_apb_error_with_ready``, ``a_apb_data_quiet``, ``a_apb_ready_in_access``, ``a_apb_wait_bound`` in ``trn_seq_checker``
   * - AXI4-Stream words held until accepted, quiet ports in reset
     - ``a_axis_hold``, ``a_reset_quiet`` in ``trn_seq_checker``
   * - Window time-out and relaunch never taken
     - ``a_proof_no_timeout``, ``a_proof_no_pre_relaunch``, ``a_proof_no_sts_relaunch`` in ``trn_seq_proof_checker``
   * - Window requests only while allowed, the CIR held only after ``pac_done`` and only in search
     - ``a_proof_own_pre_window``, ``a_proof_own_sts_window``, ``a_proof_own_hold_rise``, ``a_proof_own_hold_search`` in ``trn_seq_proof_checker``
   * - Writer room, packet size and wait
     - ``a_fifo_push_room``, ``a_room_at_handoff``, ``a_wait_ends_with_room``, ``a_packet_size``, ``a_pld_addr_quiet`` in ``trn_seq_checker``
   * - FIFO word count, bound and room at each push
     - ``a_fifo_count``, ``a_fifo_bound``, ``a_fifo_push_room`` in ``trn_seq_checker``
   * - FIFO order and data, against a queue of every word written
     - ``a_fifo_order`` in ``trn_seq_checker``
   * - SEC-DED flags alone and with data, clean words as stored, a corrected word one bit from its code word
     - ``a_secded_flags_alone``, ``a_secded_flags_valid``, ``a_secded_clean``, ``a_secded_single`` in ``trn_secded_checker``, bound to every decoder in the top-level testbench and in the SEC-DED bench
   * - One reader per cycle on free banks of the owned set, valid pulses 3 cycles after the take, window data from the bank read
     - ``a_ports_one_reader``, ``a_ports_banks_free``, ``a_ports_set``, ``a_ports_fpt_valid``, ``a_ports_pld_valid``, ``a_ports_win_valid``, ``a_ports_win_bank``, ``a_ports_one_valid`` in ``trn_pac_ports_checker``, and ``a_win_latency``, ``a_port_free`` in ``trn_pac_checker``
   * - Lanes issued while the CIR is held write the other set, the committed set holds, the unit stays in search
     - ``a_hold_issue``, ``a_hold_set``, ``a_hold_search`` in ``trn_pac_hold_checker``, and ``a_hold_kept`` in ``trn_pac_checker`` for every write
   * - Search sums read back within their bound, exact updates with no saturation
     - ``a_leak_stored_bound``, ``a_leak_exact``, ``a_leak_first`` in ``trn_pac_lane_checker``
   * - Traceback sizes and engine idle at each start
     - ``a_trace_sizes``, ``a_engine_free`` in ``trn_pld_vit_checker``
   * - Read cycles and addresses of a traceback
     - ``a_read_schedule``, ``a_read_address`` in ``trn_pld_vit_checker``
   * - Bit cycles, last bit and the bounds of 66, 80 and 119 cycles
     - ``a_bit_schedule``, ``a_last_schedule``, ``a_block_first_bit``, ``a_block_busy``, ``a_final_last_bound`` in ``trn_pld_vit_checker``

Run times of ``make formal``, as it prints them, on a machine of 8 cores that carried a load average of about 26 to 30 from other jobs at the time. The cover tasks vary most with the load, and an idle machine takes less:

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``trn_seq_fifo`` prove
     - Pass
     - 9 s
   * - ``trn_seq_fifo`` cover
     - Pass
     - 54 s
   * - ``trn_pld_vit_trace`` prove
     - Pass
     - 3 s
   * - ``trn_pld_vit_trace`` cover
     - Pass
     - 2 s
   * - ``trn_seq_fsm_abort`` prove
     - Pass
     - 1 s
   * - ``trn_seq_fsm_abort`` cover
     - Pass
     - 1 s
   * - ``trn_seq_writer`` prove
     - Pass
     - 2 s
   * - ``trn_seq_writer`` cover
     - Pass
     - 64 s
   * - ``trn_seq`` prove
     - Pass
     - 8 s
   * - ``trn_seq`` cover
     - Pass
     - 75 s
   * - ``trn_secded`` prove
     - Pass
     - 27 s
   * - ``trn_secded`` cover
     - Pass
     - 2 s
   * - ``trn_pac_leak`` prove
     - Pass
     - 17 s
   * - ``trn_pac_leak`` cover
     - Pass
     - 2 s
   * - ``trn_pac_ports`` prove
     - Pass
     - 5 s
   * - ``trn_pac_ports`` cover
     - Pass
     - 2 s
   * - ``trn_pac_hold`` prove
     - Pass
     - 18 s
   * - ``trn_pac_hold`` cover
     - Pass
     - 28 s
   * - ``make formal``
     - Pass
     - 5.4 min

The proofs reach the exclusive ownership of the CIR RAM sets in part. ``trn_seq`` proves the sequencer's share of it (window reads only while no attempt runs or the CIR is held, the hold only after ``pac_done`` and only in search), ``trn_pac_ports`` proves that the three readers of the ports never meet on a bank, never meet the pipeline, and read the set the ports own, and ``trn_pac_hold`` proves that no lane issued while the CIR is held writes the held set. Three rules stay unproved and are checked by ``a_hold_kept``, ``a_port_set_whole``, ``a_done_free`` and ``a_bank_disjoint`` of ``trn_pac_checker`` in simulation only: that no write of an earlier pass is still in flight when the hold starts, that coherent passes write only the set that is not committed apart from the trailing writes of a commit, and that the ports move to a new set only after its last write. Each rests on a pass lasting at least 42 cycles against the 12 cycles of the pipeline, so an induction would need invariants that tie the position in the pass to every lane in the pipeline, and a proof from reset would need a depth of more than 100 cycles over the whole accumulator.

The proofs do not reach the whole Viterbi decoder either. The six cycles from the soft pair of a block step to the start of its traceback, and the rules that every survivor read addresses a step among the last 128 written and never the word written in the same cycle, are checked only by ``trn_pld_vit_checker`` in simulation.

Mutants
-------

The mutants are deliberate test bugs. Each one is a single-line fault in the RTL, applied only to a copy of the repository, and it shows whether a test notices the fault. No mutant is ever built into the product, and the RTL has no switch for one.

The table ``dv/mutants/mutants.tsv`` holds one row per mutant: the file and line, the kind of logic (control or data), the operator, the test that must catch the mutant and the command that runs it, and the old and new text of the line. ``scripts/mutants_draw.py`` draws the lines with ``shuf`` from a seeded random source and picks each fault from a fixed list of operators: inverted condition, swapped equality or relation, swapped add and subtract, swapped and and or, a changed constant or reset value, and a dropped last term. A line counts as control when it is a condition, sits in a reset branch, compares, or assigns a signal whose name starts with a control word (state, valid, count, clear and so on). The 30 mutants were drawn with seed ``trn-mutants-1``: 6 in the front end, 6 in acquisition, 8 in the accumulator, 5 in the first-path unit and 5 in the sequencer, 15 of them on control lines. A row leaves the table only when its line is gone or it does not build, and later draws only add rows.

The sequence unit's share, M032 to M035, was drawn when its RTL landed and committed before its first run: two rows with seed ``trn-mutants-sts-1`` over the AES and polarity files, and two with ``trn-mutants-sts-2`` over the window files. The payload unit's share, M040 to M043, was drawn in the same way from the payload RTL that first passed its own tests, and committed before its first run: one control and one data row with seed ``trn-mutants-pld-1`` over the Viterbi decoder files, named with ``unit_vit_noise_s1``, and one of each with seed ``trn-mutants-pld-2`` over the soft-bit, CRC and buffer files, named with ``pld_lengths``.

The table holds 39 rows, M001 to M044 with gaps. The requirements ask that every survivor is killed by a test or proved equivalent, with at most two waived. Every row is now killed or proved, and none is waived (see Survivors).

Running the mutants
~~~~~~~~~~~~~~~~~~~

You run every row with ``make mutants``, and ``.ci/run`` runs it after ``make elab``. ``scripts/mutants_run.sh`` first checks that every named test passes on the unmutated design. It builds each bench once in the work tree under ``$BUILD`` (the part of a command before its first ``&&``, already up to date after ``make test``), and then runs the commands side by side. It then copies the repository once per row under ``$BUILD/mutants/``, replaces the line, and runs the command of the row there, several rows at a time. Each copy builds its own simulator, which takes most of the time. The copies share their compiled objects through ``ccache`` in ``$BUILD/ccache``, because a one-line fault changes only a small part of the generated simulator. Only the first copy of a bench compiles it whole, and the next ones recompile one or two files. A row stops as soon as its named test or a watchdog prints ``FAIL``. The rows with a proof start first, then the CIR RAM rows, whose bench runs every case in one simulation, and then the others in table order.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``TRN_MUTANT_JOBS``
     - half the cores
     - Rows run at a time
   * - ``TRN_MUTANT_TIMEOUT``
     - 900
     - Wall-clock limit of one row in seconds
   * - ``TRN_MUTANT_PROOF_TIMEOUT``
     - 1800
     - Wall-clock limit of the proof of a survivor in seconds
   * - ``TRN_MUTANT_ROWS``
     - all rows
     - Row ids or units to run alone, for example ``"M012 sts"``

A mutant is killed when its command prints ``FAIL`` for the named test, or a ``FAIL`` line from a testbench cycle watchdog. A build error or a wall-clock time-out is no kill. A mutant that survives is proved equivalent when ``dv/mutants/proofs/eqy_ID.eqy`` or ``dv/mutants/proofs/miter_ID.sv`` exists and ``dv/mutants/proofs/prove.sh ID`` passes. An eqy configuration comes first. The script writes the mutated file under the module's own name as the gate, lists the unit's files for the gold and the gate, and runs eqy with one job. The configuration names the registers that must stay unmatched, so that the partition that holds them also holds the logic that hides the fault, and the proof passes only when eqy proves every partition and the designs equivalent. ``TRN_MUTANT_PROOF_ROUTE=miter`` runs the miter of a row that has both. The script applies the row to a renamed copy of the module and proves that the original and the copy agree at every output after reset. A hand-written miter is proved by SymbiYosys, with k-induction in ``smtbmc`` or with the PDR engine of abc, at the depth and with the engine that the miter file names. Where the whole state must be compared for the induction to hold, the script lists the registers of the original and the miter checks them all, except those that the miter file names on a ``// state except:`` line. A miter file that holds the line ``// miter: outputs`` instead gets its miter written by the script from the ports of the module. Both copies see the same inputs, both are held in reset in the first cycle, and every output is compared in every cycle. Its proof (``// engine: abc dprove``) starts every register at zero, including the few data registers without reset, and ABC merges the equal register pairs of the two copies by induction (``scorr``) before ``dprove`` decides what is left. Each ``// assert:`` line of the file adds an invariant that the induction needs, and the invariant is proved together with the outputs. The proof passes only when ABC shows the reduced miter unsatisfiable or the two networks equivalent, so an undecided proof fails.

Two more lines of a miter file change how it is proved. ``// parent: MODULE PATH`` lines, innermost first, put the mutated module inside renamed copies of its parents, and the compared state is then made of the registers of the outermost parent at ``PATH`` below each copy (M028, whose pass time is an output of ``trn_pac_pass`` itself). ``// miter: shared registers`` proves the miter on a product of the two copies, in which the logic of the mutant reads every register that the miter compares from its twin in the original, while the mutant's own flops stay only for the comparison, which then checks that every next value is equal. The registers of the ``// state except:`` line stay apart. The identical logic merges, so the solver meets one copy of the arithmetic, and because the miter asserts the comparison in every cycle after reset, every state that the product reaches is one the two copies reach (M010, whose two-copy miter ran over 25 minutes undecided, and which this way takes about 10 s).

A survivor with no decided proof can be listed in ``dv/mutants/known_failures.txt``, one id per line with its reason after a ``#``. The run reports it as a known failure and does not run its proof again, and it counts neither as passed nor as failed. At most two other survivors may be waived in ``dv/mutants/waivers.txt``, each with its reason, and a run fails when the file names more than two. The run ends with ``N passed, M failed``, where killed, proved and waived rows pass, and it fails for any other survivor, stale line, build error or time-out.

A run writes its results to ``$BUILD/mutants/results.tsv``, one line per row with its result and the file and line it was applied to. The committed ``dv/mutants/results.tsv`` holds the result of each row as it was last recorded, ``not_run`` for a row whose RTL changed before it was run again. It is copied from the run of ``.ci/run`` (see Results).

The requirements name eqy or mcy for the equivalence proofs. Four rows are proved with eqy, and four keep a miter for the reasons given under Survivors. ``.ci/run`` checks that eqy is on the path.

Keeping the table in step
~~~~~~~~~~~~~~~~~~~~~~~~~

When the RTL changes, you run ``scripts/mutants_repoint.py``. It moves every row whose old text no longer stands at its line to the line of its unit where that text now stands. When the text stands at several lines, it follows the diff of the file from the last committed table in which the row still matched. When every match lies in one other file of the unit, the line moved there with its neighbours, and the script follows the diff from the old file to that one. A row whose text stands nowhere in its unit is left as it is, and the next run reports it as stale. Such a row leaves the table, and a replacement is drawn in the same unit and of the same kind with a new seed, then committed before it is run.

Every run of ``scripts/mutants_run.sh`` also locates moved lines in this way on its own copy of the table, and it lists each row it moved. A run on RTL that changed after the last re-pointing therefore still applies every row to its own line, while a row whose line is gone still fails as stale.

No row has been redrawn and no fault has been rewritten. The kind, operator, old text and new text of every row are those of its draw. When ``scripts/mutants_draw.py`` is run again with seeds ``trn-mutants-1`` and ``trn-mutants-2`` on the RTL that those draws read, it gives the lines and faults of M001 to M031. Many lines have moved since. M007, M008 and M010 moved from ``trn_fpt.v`` to ``trn_fpt_engine.v`` when the two first-path instances became one engine, and M011 moved with them and then to ``trn_fpt_ops.v``. M025 moved from ``trn_pac_ctrl.v`` to ``trn_pac_post.v``, and M027 and M028 to ``trn_pac_pass.v``, when the accumulator control was split. M043 moved from ``trn_pld_soft_pos.v`` to ``rtl/common/trn_slip_track.v`` with the shared slip tracking. The other rows moved within their own files, except M001, M002, M009, M024, M030, M032, M033, M036 to M038, M040 and M041, which stand at the lines they were drawn on.

These rows have left the table:

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
     - Last result
     - Replaced by
   * - M026
     - Drawn on ``if (eval_s2 && !clear) begin`` of ``trn_pac_sfd.v`` (``swap_and_or``). The registered SFD correlation moved the line before the first table was committed, and the row was left out of that table although its text still stood at another line of the file
     - None recorded
     - M031, seed ``trn-mutants-2``. M026 itself is back in the table (see below)
   * - M020, M021, M022
     - Their file, the growth table ``trn_acq_rho_rom.v``, is gone, because the detector now takes its threshold factors from ``trn_acq_thr_rom.v``
     - Killed by ``unit_rho_table``
     - M036, M037, M038, seed ``trn-mutants-3``, all three drawn on ``trn_acq_thr_rom.v`` and named with ``unit_thr_table``
   * - M018
     - Its line in ``trn_acq_cfo.v`` is gone with the lagged carrier estimate
     - Killed by ``unit_mf_detect_s1``
     - M039, seed ``trn-mutants-4``
   * - M035
     - Its line in ``trn_sts_ctrl.v`` is gone, because the lane offset function moved to ``rtl/include/trn_funcs.vh``, shared with the payload unit
     - Killed by ``sts_clean``
     - M044, seed ``trn-mutants-5``, drawn on the window files of the sequence unit and named with ``sts_clean``

M026 left against the table's rule, since its line had only moved. It is back with the fault of its draw. Its text ``if (eval_s2 && !clear) begin`` was split into ``if (clear) begin`` and ``end else if (eval_s2) begin`` while the SFD detector held a miss count, and the row then applied the fault to the second line as ``end else if (eval_s2 || !clear) begin``. The preamble check no longer keeps state in the detector, so the drawn text stands again at line 278 and the row holds the drawn fault ``if (eval_s2 || !clear) begin``, which makes the detector evaluate a stale result in every cycle without ``clear``. It is named with ``unit_cirram_outcomes_s1``, which covers the false SFD, the rejected candidates and the timeout that this stage decides. M031 stays, because a later draw only adds rows. M018, M020 to M022 and M035 left because their lines are gone, each after it had been killed, and they stay out.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Kind
     - Operator
     - Test
     - Result
   * - M001
     - ``trn_fe_dc_rail.v``
     - control
     - ``reset_value``
     - ``clean_l31_s4``
     - Proved equivalent
   * - M002
     - ``trn_fe_nco.v``
     - control
     - ``change_constant``
     - ``mutant_track_update_rearm``
     - Killed
   * - M003
     - ``trn_fe_trk.v``
     - control
     - ``invert_condition``
     - ``one_sample_short``
     - Killed
   * - M004
     - ``trn_fe_agc.v``
     - data
     - ``change_constant``
     - ``clean_l127_s4_agc``
     - Killed
   * - M005
     - ``trn_fe_agc.v``
     - data
     - ``change_constant``
     - ``mutant_agc_quiet_window``
     - Killed
   * - M006
     - ``trn_fe_trk.v``
     - data
     - ``change_constant``
     - ``one_sample_short``
     - Killed
   * - M007
     - ``trn_fpt_engine.v``
     - control
     - ``reset_value``
     - ``clean_l31_s4``
     - Proved equivalent
   * - M008
     - ``trn_fpt_engine.v``
     - control
     - ``change_constant``
     - ``clean_l31_s4``
     - Killed
   * - M009
     - ``trn_fpt_mul.v``
     - data
     - ``change_constant``
     - ``clean_l31_s4``
     - Proved equivalent
   * - M010
     - ``trn_fpt_engine.v``
     - data
     - ``change_constant``
     - ``clean_l31_s4``
     - Proved equivalent
   * - M011
     - ``trn_fpt_ops.v``
     - data
     - ``change_constant``
     - ``mutant_weak_first_path``
     - Killed
   * - M012
     - ``trn_seq_fsm.v``
     - control
     - ``invert_condition``
     - ``rearm_errors``
     - Killed
   * - M013
     - ``trn_seq_fsm.v``
     - control
     - ``change_constant``
     - ``mutant_sync_before_first``
     - Killed
   * - M014
     - ``trn_seq_regs.v``
     - control
     - ``drop_term``
     - ``mutant_report_count``
     - Killed
   * - M015
     - ``trn_seq_writer.v``
     - data
     - ``change_constant``
     - ``clean_l31_s4``
     - Killed
   * - M016
     - ``trn_seq_fsm.v``
     - data
     - ``change_constant``
     - ``clean_l31_s4``
     - Killed
   * - M017
     - ``trn_acq_cfo.v``
     - control
     - ``invert_condition``
     - ``clean_l31_s4``
     - Killed
   * - M019
     - ``trn_acq_detect.v``
     - control
     - ``change_constant``
     - ``clean_l31_s4``
     - Killed
   * - M023
     - ``trn_pac_ports.v``
     - control
     - ``reset_value``
     - ``unit_cirram_assertions_s1``
     - Killed
   * - M024
     - ``trn_pac_metric.v``
     - control
     - ``invert_condition``
     - ``unit_cirram_clean_l16_s4_s1``
     - Killed
   * - M025
     - ``trn_pac_post.v``
     - control
     - ``invert_condition``
     - ``unit_cirram_saturation_s1``
     - Killed
   * - M026
     - ``trn_pac_sfd.v``
     - control
     - ``swap_and_or``
     - ``unit_cirram_outcomes_s1``
     - Killed
   * - M027
     - ``trn_pac_pass.v``
     - data
     - ``drop_term``
     - ``unit_cirram_gain_s1``
     - Killed
   * - M028
     - ``trn_pac_pass.v``
     - data
     - ``swap_add_sub``
     - ``unit_cirram_random_s1``
     - Proved equivalent
   * - M029
     - ``trn_pac_div.v``
     - data
     - ``change_constant``
     - ``unit_cirram_clean_l16_s4_s1``
     - Proved equivalent
   * - M030
     - ``trn_pac_lane.v``
     - data
     - ``change_constant``
     - ``unit_cirram_search_ceiling_s1``
     - Proved equivalent
   * - M031
     - ``trn_pac_div.v``
     - control
     - ``invert_condition``
     - ``unit_cirram_clean_l16_s4_s1``
     - Killed
   * - M032
     - ``trn_sts_aes.v``
     - control
     - ``reset_value``
     - ``unit_aes_s1``
     - Proved equivalent
   * - M033
     - ``trn_sts_aes_round.v``
     - data
     - ``drop_term``
     - ``unit_aes_s1``
     - Killed
   * - M034
     - ``trn_sts_ctrl.v``
     - control
     - ``swap_and_or``
     - ``sts_abort_window``
     - Killed
   * - M036
     - ``trn_acq_thr_rom.v``
     - data
     - ``change_constant``
     - ``unit_thr_table``
     - Killed
   * - M037
     - ``trn_acq_thr_rom.v``
     - data
     - ``change_constant``
     - ``unit_thr_table``
     - Killed
   * - M038
     - ``trn_acq_thr_rom.v``
     - data
     - ``change_constant``
     - ``unit_thr_table``
     - Killed
   * - M039
     - ``trn_acq_detect.v``
     - control
     - ``change_constant``
     - ``clean_l31_s4``
     - Killed
   * - M040
     - ``trn_pld_vit.v``
     - control
     - ``swap_and_or``
     - ``pld_lengths``
     - Killed
   * - M041
     - ``trn_pld_vit_metric.v``
     - data
     - ``drop_term``
     - ``unit_vit_noise_s1``
     - Killed
   * - M042
     - ``trn_pld.v``
     - control
     - ``drop_term``
     - ``pld_length_invalid``
     - Killed
   * - M043
     - ``trn_slip_track.v``
     - data
     - ``drop_term``
     - ``pld_long_preamble_ppm``
     - Killed
   * - M044
     - ``trn_sts_ctrl.v``
     - data
     - ``change_constant``
     - ``sts_clean``
     - Killed

The ``make mutants`` of ``.ci/run`` on this release ran the whole table of 39 rows, four at a time on an otherwise idle machine of 8 cores, in 9.4 min, and ended 39 passed, 0 failed: 31 killed and 8 proved equivalent, none waived and none listed as a known failure. Before it, M026 was run alone with ``TRN_MUTANT_ROWS="M026" TRN_MUTANT_JOBS=1 make mutants``. The mutant failed ``unit_cirram_outcomes_s1`` on 312 of its 3,524 checks, starting with an SFD event and a freeze event that the model does not expect and a false SFD error.

The committed ``dv/mutants/results.tsv`` is the result file of that run.

In the first run 19 mutants survived, which showed where the tests were thin. Four were killed by existing tests that the table had not named: automatic re-arm for M012, a bound checker assertion at the top level for M019 (the matched filter bench stops at the assertion before it can report the test), the CIR RAM checker for M023 and the saturation test for M025. Seven needed new tests:

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Stimulus and check
   * - ``mutant_agc_quiet_window``
     - M005
     - Two AGC windows of exact zeros before the frame, so the window after the first up step also sums to zero
   * - ``mutant_weak_first_path``
     - M011
     - A first path at half the amplitude of a path 8 samples later, so the leading edge lies before the peak and the noise threshold decides it
   * - ``mutant_sync_before_first``
     - M013
     - A time base sync between the arm write and the first sample, which must not set the sync flag
   * - ``mutant_report_count``
     - M014
     - Two acquisition timeouts, then ``CNT_REPORTS`` must read 2
   * - ``unit_rho_table``
     - M020, M021, M022
     - Every entry of the growth table against the exact rule of the acquisition specification (``dv/unit/rho``), removed together with the growth table

The other rows whose test changed were named with tests that kill them. M034 was drawn with ``sts_clean`` and is named with ``sts_abort_window``, an abort inside the STS window that the bound assertion against accumulation after ``seq_stop`` catches. When the lagged carrier estimate landed, ``unit_mf_detect_s1`` became a known failure, because the matched filter bench still expects the former estimate, so M017 is named with ``clean_l31_s4``, which kills it. M040 was drawn with ``unit_vit_noise_s1`` and is named with ``pld_lengths``. Its Viterbi bench run stops at the checker assertion ``a_end_in_time`` before any test of the bench reports, and the top-level case receives no payload bits. M042 was drawn with ``pld_lengths``, which has no length error, and is named with ``pld_length_invalid``, where the checker assertion that no bit, step or tracking event follows a length error catches it.

M043 was drawn with ``pld_lengths`` and survived every payload case of the suite at first. It counts the newest drift slip before the SFD even when it came before ``pac_sfd_index``, which moves the payload origin by one sample, but the payload cases at 40 ppm have preambles too short for a drift slip to fall before the SFD. The case ``pld_long_preamble_ppm`` adds a 20-octet payload to the 1,024-symbol preambles at +40 and -40 ppm of ``ppm_long_preamble``, and the mutant fails it on the first payload tracking event of both frames (RTL 873955328, model 894009344 in the in-phase part of the first one), so the row names that case. The line later moved, with the slip recording that the payload unit and the sequence unit had each written, into the shared ``rtl/common/trn_slip_track.v``, so the fault now moves the STS window of such a frame as well.

Survivors
~~~~~~~~~

Eight survivors are equivalent, and a tool proves each of them. Four are proved with eqy from a configuration ``dv/mutants/proofs/eqy_ID.eqy``, and four with a miter ``dv/mutants/proofs/miter_ID.sv`` in SymbiYosys or ABC (see Running the mutants).

.. list-table::
   :header-rows: 1

   * - Row
     - Why the fault cannot be seen
     - Proof
   * - M001
     - The DC estimate pipeline register is reloaded in the first cycle after reset, so its reset value reaches the output for one cycle only. That sample comes before any attempt can start and is never used
     - Miter, outputs equal from the second cycle after every reset, depth 3, ``smtbmc`` with bitwuzla
   * - M007
     - The extra peak clear in the first cycle after reset finds the peak search already at its reset state
     - eqy, with the peak clear, the magnitude valid chain and the peak quad valid left unmatched so that they stay inside the peak partitions, induction at depth 2 and then 10 with yices. The earlier miter (``scorr`` and ``dprove`` in ABC) stays in the directory and runs with ``TRN_MUTANT_PROOF_ROUTE=miter``, because it starts the few data registers without reset at zero and compares the outputs that read them, which eqy leaves undefined
   * - M009
     - The bit shifted into the multiplier operand never reaches its top bit before the product is done
     - eqy, with the operand shifter and its control unmatched, induction at depth 24 with yices
   * - M010
     - The slip count that ``seq_start`` clears is read only in the timestamp states. The engine enters them only at ``pac_done``, which loads the count from ``pac_slip_pending``, or at the start of the STS run, which loads zero, and the path test never reads it
     - Miter on shared registers, all other state and the outputs equal in every cycle, with the invariant that the slip counts differ only in ``IDLE``, ``WAIT``, ``PATH`` and ``REF``, k-induction at depth 3 with yices
   * - M028
     - The time of pass 0 taken at ``first_begin`` with the lane offset added is replaced at every pass boundary. ``first_begin`` comes by the third boundary of a coherent start, so a wrong time is held only for pass 0, 1 or 2, and the SFD detector never declares a pass below ``N_sfd - 1``
     - Miter of ``trn_pac_ctrl`` with the SFD detector joined as in ``trn_pac`` and every other unit's outputs free. Outputs and all other state equal. The pass, record and candidate times are equal unless they belong to pass 0 to 2, ``first_begin`` comes before the third boundary, and passes reach the SFD detector in order. The matched filter index is taken to step by 0 or 3 samples a cycle, which ``a_index_step`` in the port checker of the top-level testbenches asserts from reset in every top-level run. k-induction at depth 1 with bitwuzla
   * - M029
     - The initial quotient bits are shifted out before the ratio is formed
     - eqy, with the quotient and the step control unmatched, PDR in abc
   * - M030
     - A search sum stays at or below ``2^27 - 1`` (see CIR RAM pipeline), so the saturation of the leaky sum is never reached
     - Miter, outputs equal when every search pass reads a sum below ``2^27`` at the unit scale, and every written sum keeps that bound, depth 8, ``smtbmc`` with yices
   * - M032
     - The AES round counter is read only while the core is busy, and every start loads it, so its reset value never reaches an output
     - eqy, with the round counter unmatched, the S-box ROMs mapped to logic and the busy flag bound into every partition that reads the counter, PDR in abc

The requirements name eqy or mcy for these proofs. M001, M010, M028 and M030 are not proved with eqy. eqy cuts the design at matched nets and proves each partition with its cut points free. M010 and M028 hold only under an invariant that ties the two copies' states to the control state (the slip counts, and the pass times), which a partition with a free state register cannot use, and eqy found the partition of ``first_slip`` not equivalent for M010 at its base case. M001 differs at the output ``d_s3`` in the first cycle after every reset, so eqy finds the two modules different, and its miter proves the outputs equal only from the second cycle. M030 differs whenever the leaky search sum overflows, which only the bound on the search sums rules out, and eqy cannot constrain the inputs of the two designs. Each eqy configuration can fail: run against a fault that really differs (the operand shifted in at the wrong end for M009, the count loaded with one step less for M029, the round counter started at 0 for M032, the peak clear in every cycle for M007), each gave a partition that was not equivalent. mcy was not tried.

M002 keeps every entry of the front-end NCO's tracking queue pending at ``seq_start`` and ``seq_stop``. It survived ``one_sample_short`` and was waived until this release. Two tests now kill it. ``unit_nco_start_stop`` of the NCO unit testbench ends attempts that have waiting updates and a pending load. At the top level, ``mutant_track_update_rearm`` ends a preamble with P = 128 and a carrier residual of 150 kHz in the SFD timeout at pass 4, while the tracking update of pass 3 still waits for a sample 87 samples after the first sample of the automatic re-arm, and the re-armed attempt must equal the model. The row names the top-level case, whose carrier estimate on the mutant reads ``000969ff`` against the model's ``0009c9ff``. An earlier case that aborted in accumulation and then armed for a scored frame did not kill it, because the arm came too late and the waiting update was small.

No row is waived, and ``dv/mutants/waivers.txt`` and ``dv/mutants/known_failures.txt`` hold only their headers.

Synthesis, layout and gate-level runs
-------------------------------------

These targets run outside CI, because each takes from minutes to hours. They call the stock OpenROAD flow on ASAP7 (``FLOW_HOME``, by default ``/opt/orfs/flow``) with one configuration, ``syn/config.mk``, and one set of constraints, ``syn/trn_rx.sdc``, for the whole block and for each unit.

Synthesis
~~~~~~~~~

``make synth`` synthesizes ``SYN_TOP`` (by default ``trn_rx``) from ``SYN_LIST`` (by default ``rtl/trn_rx_syn.f``). For the whole block it keeps each unit as a module of its own. It prints the cells and the area of every module and then times the netlist at the slow corner with OpenSTA. The reset net is not buffered before placement, so recovery and removal checks are off there, and the release of the reset is timed only in the layout of each unit. The clock is ideal, so every flop, the reference flop of the port delays included, sees it at time zero. The summary is written to ``build/synth/timing_summary.txt`` and the 20 worst setup and hold paths to ``worst_setup.txt`` and ``worst_hold.txt`` beside it. To synthesize one unit, you set ``SYN_TOP`` to the unit and ``SYN_LIST`` to a file list that holds the common cells and the unit.

Layout
~~~~~~

``make pnr`` runs the flow for every unit of ``UNITS`` (by default every unit) in ``build/pnr/UNIT`` and then ``scripts/pnr_check.py`` on the run. The check reads the router DRC count from the metrics of detail routing and the worst slack over both corners from the metrics of the final report. It then loads the routed database with its extracted parasitics in OpenROAD (``syn/corners.tcl``), times it at each corner, and counts the signal nets that have two or more pins and no routed wire. The per-corner report and its worst paths are written to ``reports/asap7/UNIT/base/7_corners.rpt`` and ``7_corners.rpt.paths`` of the run.

A unit laid out alone has flops of its neighbouring units behind its ports. ``syn/trn_rx.sdc`` times every port from the clock pin of one of the design's own flops (``-reference_pin``, the first DFF by instance name), so the port delays follow the design's own tree in every view of the flow: ideal before clock tree synthesis, then the estimated tree, the tree after global routing and the extracted tree. This assumes that the tree above the units gives the flops of every unit the clock at one time, within the hold uncertainty. An input can change 32 ps after the clock at the reference flop (the clock-to-output time of a DFFHQNx1 at the fast corner), and an output must hold for 35 ps after it (its hold time). The maximum delays are 673 ps on the inputs and 1,127 ps on the outputs, the shares of the 3,005 ps period that the paths outside the design take. ``rst_n`` is timed like any other input, by the recovery and removal checks of every reset flop, except in ``trn_rx``, where it feeds only the reset synchronizer and is a false path. Hold checks have a clock uncertainty of 25 ps and setup checks 50 ps. The hold repair works to a margin of 30 ps (``HOLD_SLACK_MARGIN``), because its last pass uses the parasitics estimated after global routing, and at the pins of the register file macro of ``trn_pld`` the extracted parasitics came out up to 22 ps worse than that estimate. ``7_corners.rpt.paths`` starts with the clock latency of the design's own tree at each corner.

.. list-table::
   :header-rows: 1

   * - Figure
     - Rule
   * - Cells and macros of the final database, without fill, decap and tap cells, and their area
     - Reported only
   * - Worst setup slack and worst hold slack at WC and at BC
     - At least 0 ps
   * - Router DRC violations
     - 0
   * - Unrouted nets
     - 0
   * - Worst setup and hold slack of the flow over both corners
     - Within 1 ps of the worse corner above

The check fails when a result, a report or a figure is missing, when a line of the corner report cannot be read, and when a rule is broken.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the netlist of ``make synth`` twice, and fails without it. The RAM macros are replaced by the behavioural models of ``dv/gate/trn_gate_macros.v``. Their read data is unknown after a cycle without a read, and a register-file read of the word written in the same cycle returns X, so a netlist that relies on either shows X.

The reset run (``x``) uses Icarus Verilog 13 (``/usr/local/bin/iverilog``) with the platform's standard-cell models (RVT, TT). ``dv/gate/trn_gate_x_tb.v`` starts every flop at X, holds ``rst_n`` low for 16 cycles with idle inputs, releases it, runs 200 cycles and reads the ``ID`` register. ``pready``, ``pslverr``, ``m_axis_tvalid``, ``m_axis_tlast``, ``irq`` and ``rf_gain`` must be known in every cycle from the fourth cycle of reset on, and the ``ID`` read must return known bits.

The frame run (``frame``) builds the top-level testbench around the netlist in Verilator, with ``TRN_GATE`` defined, and runs the case ``gate_clean``: one clean frame (L = 31, S = 4, 24 preamble symbols, 1,024 STS pulses), whose report must equal the model's bit for bit. The build takes the platform's combinational cell models and the flop and clock-gate models of ``dv/gate/trn_gate_seq_cells.v``, because the platform models of those cells take their inputs through the delayed nets of their timing checks, which Verilator leaves undriven. ``TRN_GATE`` leaves out the payload trace inside the decoder and the RAM backdoor, which the netlist does not have, so a case that injects RAM errors fails in this build. The bound checkers are not compiled.

With ``GATE_UNIT`` set to a unit (for example ``make gate GATE_UNIT=trn_seq``), both runs take the module of that unit from the netlist of ``make synth``, where every unit is kept as a module of its own, and simulate it among the RTL of the other units. You can give the netlist of a unit synthesized alone with ``NETLIST``. In Icarus the RTL then runs with its plain RAM models (``SYNTHESIS`` defined), so that its memories also start at X.

Results
~~~~~~~

``make synth`` of the whole block was not run on this release. Its last run, on the RTL before the carrier, first-path and false-SFD changes and under the earlier constraints (a minimum input delay of 550 ps and a hold uncertainty of 50 ps), gave 581,717 cells and 85,831 um^2 before placement:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um^2)
   * - ``trn_fe``
     - 51,676
     - 6,785
   * - ``trn_acq``
     - 161,862
     - 25,000
   * - ``trn_pac``
     - 95,471
     - 18,466
   * - ``trn_sts``
     - 155,526
     - 20,008
   * - ``trn_fpt``
     - 37,789
     - 4,787
   * - ``trn_pld``
     - 45,414
     - 6,080
   * - ``trn_seq``
     - 33,974
     - 4,704
   * - Top level
     - 5
     - 1

At the slow corner the worst setup slack was +995.4 ps, on the path from ``u_pac/u_metric.step[0]`` to ``u_pac/u_metric.p_ii_hi[29]``, and the worst hold slack -2.3 ps, on the paths from the decision flops ``u_pld/u_vit.u_metric.metric_decision_s2`` into the write-data pins of the survivor register file ``u_pld/u_vit.u_survivor.macro``, whose hold time is 50 ps. The synthesis figures of each unit alone on this release are in the README.

``make pnr UNITS=trn_pld CORES=4`` was run twice on an earlier release, on RTL that this release shares, with ``HOLD_SLACK_MARGIN`` at 10 ps and then at 30 ps. ``scripts/pnr_check.py`` gives:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um^2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - DRC
     - Unrouted nets
   * - ``trn_pld``, margin 10 ps
     - 47,945
     - 6,345
     - +955.84
     - +22.63
     - +1,681.87
     - -11.86
     - 0
     - 0
   * - ``trn_pld``, margin 30 ps
     - 51,301
     - 6,589
     - +938.66
     - +60.54
     - +1,672.29
     - -3.99
     - 0
     - 0

Both runs fail their check on the hold slack at the fast corner, and every violation lies on a pin of the survivor register file macro ``u_vit.u_survivor.macro``, whose library hold time is 50 ps and whose clock pin the tree reaches about 26 ps after the flops that drive it. The first run inserted 703 hold buffers after clock tree synthesis and 259 after global routing, and ended with 76 violating endpoints at the fast corner (64 write data, 6 write address and 6 read address pins, down to -11.86 ps). The second inserted 3,947 and 371 and ended with 2 read address pins at -3.99 ps. The repair after global routing worked to 30 ps on its estimate, so on these pins the extracted parasitics of the detailed routes are more than 30 ps worse than the estimate. No port path violates at either corner in either run. The tree reaches the unit's flops and the macro at 143.5 to 177.3 ps at the fast corner and at 242.6 to 325.4 ps at the slow corner (``7_corners.rpt.paths``). Detail routing took 67 minutes at a peak of 15.0 GB and 39 minutes at 15.3 GB.

``make pnr UNITS=trn_pac`` was run on this release, first with ``CORES=4`` and then, resumed after global routing, with ``CORES=2``. The unit placed with 117,079 instances after clock tree synthesis, and no signal net has more than 200 pins. Both detail routing runs ran out of the machine's 23 GB in the first iteration. With 4 threads the router held 9.8 GB at 10% of the iteration and 20.6 GB at 20%, and the system killed it at 23.7 GB near 30%. With 2 threads it held 9.4 GB at 10% and was stopped at 19.3 GB. The router's memory follows the share of the iteration done rather than its thread count, so ``trn_pac``, and the larger ``trn_acq`` and ``trn_sts``, need a machine with more memory or other router settings.

``trn_seq`` was laid out on an earlier release under the earlier port constraints, whose minimum delays came from its tree after clock tree synthesis, and missed fast-corner hold by 32.12 ps on the output port ``seq_sts_win_req`` (45,587 cells, WC +1,041.21 ps setup and +57.94 ps hold, BC +1,576.00 ps setup, 0 DRC, 0 unrouted nets). On the extracted parasitics its tree reached its flops 58 to 76 ps earlier than the estimate that those figures came from, which is why the present constraints time the ports from a flop of the unit's own tree. It has not been laid out under them. The other units were not laid out on this release.

``make gate`` was not run on this release. On an earlier release it was run unit by unit, with ``GATE_UNIT`` set to each unit in turn and the unit's module taken from the netlist of ``make synth``:

.. list-table::
   :header-rows: 1

   * - Unit netlist
     - Reset from X (Icarus)
     - Clean frame (Verilator)
   * - ``trn_fe``
     - Pass
     - Pass
   * - ``trn_acq``
     - Pass
     - Pass
   * - ``trn_pac``
     - Pass
     - Pass
   * - ``trn_sts``
     - Pass
     - Pass
   * - ``trn_fpt``
     - Pass
     - Pass
   * - ``trn_pld``
     - Pass
     - Pass
   * - ``trn_seq``
     - Pass
     - Pass

Every reset run had all six control outputs known from the fourth cycle of reset to cycle 225 and read ``ID`` as 0x544E5201. Every frame that passed gave a report equal to the model's, with a timestamp 0.88 cm from the truth. The netlist of ``trn_seq`` synthesized alone passed both runs as well.

The whole netlist was not simulated. Its Icarus compile had reached 7 GB of memory after 13 minutes, with a layout run on the same machine, and was stopped. A Verilator build of the whole netlist was not tried, because a netlist of 38,000 cells took 50 s and 0.6 GB to convert and 2.5 minutes to compile with four jobs, which puts the whole netlist at more than an hour.
