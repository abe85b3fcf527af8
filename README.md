# Trnava-UWB receive baseband

Trnava-UWB is the receive baseband of an impulse-radio UWB ranging chip, one instance per receive chain. It takes three complex 6-bit ADC samples per cycle at 332.8 MHz (two samples per chip at 499.2 MHz), acquires a ternary-coded preamble, accumulates a 1,024-tap channel impulse response (CIR) in SEC-DED protected RAM, detects the start-of-frame delimiter, correlates the AES-scrambled timestamp sequence (STS) into a second 256-tap CIR, finds the first path of both to 1/64 sample, cross-checks them, decodes the optional convolutionally coded payload and reports every receive attempt over AXI4-Stream. Registers and both CIRs are on APB4.

```
 adc 3 x 6b I/Q --> trn_fe --3 x 8b I/Q--+--> trn_acq --3 x MF out--> trn_pac --> CIR RAM (8 x 256 x 64, SEC-DED)
 rf_gain <------   DC, gain, AGC,        |    127-tap ternary MF,       search sums, coherent passes,
                   NCO, 3 CORDICs,       |    pulse filter, per-pass    gain rescale, level passes, slips,
                   tracking, drift       |    threshold, carrier est.   symbol metric, SFD detector
                        ^                |          |                         |  SFD, peak, CIR reads
                        |                +--> trn_sts: AES-128 CTR, 256-tap STS window <--+
                        |                          |  STS CIR rows                        |
                        +-- NCO load, tracking ----+                                      v
                        |                |         +-----> trn_fpt: one engine, preamble CIR, then STS CIR
                        |                |                              |  cross-check    |
                        |                |                              |     first path, |
                        +-- tracking ----+--> trn_pld <-----------------|------ CIR reads +
                                              fingers, soft bits,       |
                                              Viterbi, CRC, buffer      |
                                                   |                    |
                                                   v                    v
 APB4 <------> trn_seq: registers, frame state machine, report writer
                  |
                  +--> AXI4-Stream reports and payload octets, irq
```

## Features

These work in this release and are tested at the top level against the bit-exact C reference model:

- Front end: per-sample DC removal, digital gain with clip counting, AGC with hold-off, settling delay, gain-step tags and freeze and a window of at least one symbol, NCO with three pipelined CORDIC derotators, second-order carrier tracking loop with gains stepped from wide to narrow and a frequency limit, sample-clock drift slips and the drift fraction at every pass start, NCO phase capture at the exact middle STS pulse, following the drift slips from the request on.
- Acquisition: 127-tap ternary matched filter at three samples per cycle for S = 4 and 16, a (1, 2, 1) pulse filter before the search magnitude, leaky noncoherent search sums with a threshold per pass from a clipped noise floor and a table of the noise-only distribution at that pass, a restart of the pass statistics after an AGC up step, two-pass confirmation, a restart of the search with fresh sums at every detection candidate while the candidate is tested, replacement of the candidate under test by a confirmed crossing more than 16 positions away, carrier estimate from symbol products of the pulse-filtered output at lags 1, 2, 4 and 8, and a preamble test of every strong candidate (largest sum at least four times the floor) on the same products, joined by the quarter products for up to four carrier symbols, which drops a candidate on the STS or the payload of a frame. A weak candidate passes untested.
- Preamble accumulator: eight single-port RAM banks with SEC-DED, a 12-cycle read-modify-write pipeline at three taps per cycle, search and coherent ping-pong modes, commit or discard per pass, pending gain scale and pending slip, level measurement after a gain step or a level drop (a faint pass neither adds to nor ends the run of passes in band), symbol metric on a peak window around the acquisition peak, SFD detection with erasures, SFD timeout, a false-SFD test on the sum of the two passes after the SFD, rescale pass, drift sums for the timestamp, a search restart at an origin that the acquisition unit gives, and a preamble check after a strong detection that ends an attempt when a pass of negative sign has left every SFD position that could hold it without a declaration, or when it has not committed as many passes as the SFD has symbols by its `2 * N_sfd`-th pass that is not erased, a level pass or a wait pass, so that gain steps that erase passes never end a detection on a preamble.
- Sequence unit: iterative AES-128 in counter mode under the key and counter of each attempt, with the shadow set and its fresh flag behind `STS_COMMIT`, the 256-tap STS window with 48 sign-weighted complex accumulations per cycle, drift slips at sample level, a carrier tracking error per 128-pulse block, and the STS CIR window at 0x1000.
- First path: a tap magnitude from an octant fold and four exact vectoring steps, within 0.2% of the amplitude at any carrier phase, noise estimate, leading-edge search, parabolic interpolation to 1/64 sample (exactly invariant to integer scaling of the CIR), preamble timestamp with antenna delay and the fractional drift correction, preamble quality test (`TRN_ERR_PRE_QUALITY` below `FP_QUALITY`).
- STS first path and cross-check: the first-path rules on the STS CIR, run by the preamble engine after the preamble CIR, the STS timestamp with its own fractional drift correction, the STS quality error (peak-to-noise, amplitude per pulse against the preamble, stale key and counter), and a path test that accepts an STS timestamp later than `PATH_LIMIT.LIMIT` only when the STS CIR holds a path at the preamble timestamp against reference taps of the same rows (`PATH_LIMIT.MULT`), so that a weak STS first path passes while an early preamble copy is flagged. Report words 10 to 15 carry the STS results and the NCO phase at the middle STS pulse.
- Payload: finger weights from eight preamble CIR taps around the first path, read while the STS runs, payload pulse positions that follow the drift slips, 4-bit soft bits for bursts of 1, 2, 4, 8 and 16 pulses, a decision-directed carrier tracking error per group of at least eight pulses, a K = 7 Viterbi decoder with 64 add-compare-select units, 10-bit modulo path metrics and windowed traceback in blocks of 16 steps through a 128 x 64 register file, the length check, CRC-16-CCITT and a 127-octet buffer that the report writer reads.
- Sequencer: APB4 registers with a C register header (`sw/trn_rx_regs.h`), arm, automatic re-arm, abort, CIR hold, every outcome code of the specification with a fixed priority, a payload state, one report per attempt, a separate report writer that appends the payload octets and checks FIFO room for each packet's own size, a two-packet output FIFO, level interrupt.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, `rtl/include/` localparam files, `rtl/trn_rx_sim.f` and `rtl/trn_rx_syn.f` file lists |
| `dv/` | C reference model (`dv/model`), frame generator, NumPy timing model and detector calculation (`dv/gen`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers and cover points (`dv/checkers`), test cases (`dv/tests/cases`), formal proofs (`dv/formal`), mutant table (`dv/mutants`), gate-level benches (`dv/gate`) |
| `doc/` | Specification in reStructuredText: `design.rst`, `interface.rst`, `frame_format.rst`, one file per unit, `verification.rst`, `design_review.rst` |
| `syn/` | Synthesis, timing and layout setup for the OpenROAD flow on ASAP7 |
| `sw/` | C register header `trn_rx_regs.h`, written by hand from the register table of `doc/interface.rst` |
| `scripts/` | Elaboration check, file-list reader, constant-table generators, coverage report, layout check, mutant draw, re-point and run scripts |

## Running

The test command is:

```
bash .ci/run
```

It installs the Debian and Python packages it needs (the Python ones into `build/venv`), checks the tools, and runs these make targets in order. It prints the time each target took and fails as soon as one of them fails.

| Target | Content |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the common cells and on the simulation and synthesis builds |
| `make test` | The suites of `dv/suites.txt`, side by side after the shared builds: model self-test, AES polarity and payload coding checks, register header check, unit benches (SEC-DED, RAM wrappers, matched filter, CIR RAM pipeline, AES, threshold table, Viterbi decoder), the `ci` set, the two-chain bench and the measurements of the top-level testbench. Every simulation writes its own coverage data |
| `make coverage` | Verilator line and branch coverage of `rtl/` over the runs of `make test`, per unit and in total, against 90% each, with the exclusions of `dv/coverage_waivers.txt` |
| `make cover-points` | The 67 cover points of the test plan, cover properties of the bound checkers, each hit or missed over the `ci` set |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs with a cover task each (see Formal proofs below) |
| `make mutants` | Every row of the mutant table against its own test in a copy of the repository, with the equivalence proofs of the rows that survive |

On this release `.ci/run` passed on a clean clone with an empty `HOME` in 30.2 min, with `TRN_TEST_JOBS=2` (two suites at a time) on a machine of 8 cores. `make test` took 18.5 min and ended 521 passed, 0 failed, with the fourteen listed known failures reported. `make lint` took 28 s, `make coverage` 3 s (99.4% of lines and 97.6% of branches), `make cover-points` 1 s (67 of 67 points hit), `make elab` 12 s and `make formal` 2.3 min for its 18 tasks. `make mutants` took 8.4 min for 39 rows, four at a time, and ended 39 passed, 0 failed: 31 killed and 8 proved equivalent (M007, M009, M029 and M032 with eqy, M001, M010, M028 and M030 with SymbiYosys), none waived and none listed as a known failure. You can run each target alone. `make measure-acq`, `make measure-timing`, `make measure-sts`, `make measure-pld`, `make measure-cfo` and `make measure-recovery` run one measurement each, `make sweep-sts` runs the strong-signal early-copy sweep (not part of `make test`), `make synth` synthesizes the full design and times it at the slow corner, `make pnr` runs the OpenROAD flow unit by unit, and `make gate` runs the gate-level checks. `doc/verification.rst` describes every suite, case, proof and flow.

## Measured results

Every figure below was measured with the make target named beside it. The rows of `make measure-acq` and `make measure-sts` and the recovery figures of the known issues were measured on this release, the others on the previous release, whose RTL and model this release shares outside the accumulator's preamble check. The targets are those of the customer requirements. A frame of an integrity set counts as flagged when its report is not a success.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Preamble detection, 200 frames of 32-symbol preambles at 15 dB accumulated SNR | at least 99% | 23.0% (46 of 200), each detection not ended by the preamble check within six coherent passes, against 47.0% for an ideal noncoherent detector on the same frames (1.13 dB loss) | `make measure-acq` |
| False acquisition, 200 noise-only windows of equal length | at most 1% | 0.5% (1 of 200) | `make measure-acq` |
| Preamble first-path RMS error at 20 dB CIR peak-to-noise, multipath, up to 40 ppm, every frame counted | at most 5 cm | missed as counted: 199 of 200 frames give a timestamp, with 3.58 cm RMS against the truth. Frame 199 (+40 ppm) ends in the STS quality error | `make measure-timing` |
| Same frames against the floating-point NumPy timing model | within 1 cm RMS | 2.13 cm over the 199 frames. One frame differs by more than a quarter sample (8.85 cm, a carrier residual that turns the CIR over the committed passes, 9% of the squared difference) | `make measure-timing` |
| Sequence integrity at the timing operating point, 1,024-pulse STS: wrong key, counter off by one, early copy 3 m ahead | at least 99% flagged | 100% (199 by the STS checks, 1 by an SFD timeout), 100% (199 by the STS checks, 1 by an SFD timeout), 99.5% (196 by the STS checks, 167 of them path mismatches, 3 by SFD timeouts) | `make measure-sts` (`_cir20` sets) |
| Same with a 4,096-pulse STS | at least 99% flagged | 100% (200 and 0), 100% (200 and 0), 99.5% (197 and 2) | `make measure-sts` (`_4096_cir20` sets) |
| Clean frames at the timing operating point, 1,024-pulse and 4,096-pulse STS | at most 1% flagged | 0.5% (1 path mismatch) and 0.5% (1 STS quality error) | `make measure-sts` (`measure_sts_clean_cir20`, `measure_sts_clean_4096_cir20`) |
| Further rows at 20 dB spread over all 32 preamble symbols with `SFD_CFG` 0x1028 (2.5 dB weaker per symbol): wrong key, early copy, wrong key with 4,096 pulses | at least 99% flagged | 100% (158 by the STS checks, 42 by preamble errors), 100% (149 and 51), 100% (143 and 57) | `make measure-sts` |
| Same, clean frames, and clean frames with a 4,096-pulse STS at 36 to 40 ppm | at most 1% flagged | 26.0% (4 by the STS checks, 48 by preamble errors) and 39.0% (1 and 77) | `make measure-sts` |
| Early-copy lead sweep at the timing operating point, 50 frames per lead (no target) | | flagged 38% at 0.6 m (the reset `PATH_LIMIT` of two samples), 98% at 0.9 m, 100% at 1.2 m and 1.5 m | `make measure-sts` (`sweep_sts_early_copy_lead`) |
| Early copies at a high signal level, 16 samples and 3 m ahead, one path and multipath, STS pulse-to-noise amplitude 5 and 20, 50 frames per point (no target) | | clean frames 0 of 200 flagged. Copies flagged 44 to 50 of 50 per point (12 of 100 16-sample copies on one path and 1 of 100 3 m copies in multipath pass, see the known issues) | `make sweep-sts` |
| Carrier estimate at 36 to 40 ppm of either sign, 200 frames at the timing operating point, residual inside the loop's plus or minus 20 kHz pull-in range | at most 1% outside | 2.0% (4 of 200), 8.3 kHz RMS estimate error, largest 22.3 kHz, all 4 received | `make measure-cfo` |
| STS timestamp with the drift correction, 4,096-pulse STS at -40, -25, +25 and +40 ppm | within 3 cm of the truth | -0.44, +0.78, +0.16 and -1.44 cm | `make test` (case `sts_drift_timestamp`) |
| First-path tap phase of two chains on one signal, detected 5 to 9 symbols apart, corrected by the NCO phase of report word 14 (review R6) | the channel phase difference within 2 degrees | within 0.07 to 0.56 degrees with the AGC off and 0.03 to 0.20 degrees with it on (up to 167 degrees off uncorrected) | `make test` (`make -f dv/tb/Makefile dual`, cases `dual_phase`, `dual_phase_agc`) |
| Timestamp moves by exactly 64 per sample of delay, noise-free frames with carrier offset and the AGC on but not stepping | every frame | 170 of 170 delayed frames, with 0 gain steps in report word 1 of all 204 attempts | `make test` (case `one_sample_200`) |
| Re-arm after every error path, and acquisition of the next frame | every error path re-arms acquisition within 64 cycles and acquires the next frame | Re-arm 14 to 19 cycles after word 0 of the error report is valid on the stream, and 17 cycles after room appears when the host holds `m_axis_tready` low. A re-arm is proved to follow within 26 cycles of the outcome on every input sequence. The next frame (24-symbol preamble, L = 31) after a false SFD whose STS is still on the air is missed in 0 of 40 draws when it starts 1,500 samples after the last STS pulse, 0 of 40 at 8,000 samples and 1 of 40 at 14,000 samples, and at 1,500 samples in 0 of 40 with `SFD_CFG.TIMEOUT` 24, 0 of 40 with `ACQ_CFG.MAG_SHIFT` 5, 2, 1, 1 and 4 of 40 with `ACQ_CFG.CFO_SYMBOLS` 1, 2, 4 and 15, and 7 of 40 at a pulse peak of 2.5 ADC steps in place of 12. The cases after a false SFD, an SFD timeout, an STS quality error with a payload and an arm inside another frame's STS each receive the next frame, and so do three draws that the previous release missed, with the reset setting and with one carrier symbol | `make test` (cases `rearm_errors`, `rearm_quality`, `hold_readout`, `rearm_timing`, `rearm_fifo_room`, `bp_payload_queue`, `pld_error_rearm`, `rearm_key_commit`, `false_sfd_next_frame`, `sfd_timeout_next_frame`, `sts_error_payload_next_frame`, `arm_in_sts_next_frame`, `false_sfd_next_frame_draws`, `false_sfd_next_frame_cfo1`, `sts_key_sfd_timeout`, `acq_timeout_in_test`, `acq_timeout_test_fails`), `make measure-recovery`, `make formal` |
| Abort to idle, every state | within 16 cycles | 2 to 4 cycles in simulation, and 2 cycles proved for every input sequence | `make test` (cases `abort_states`, `abort_edges`, `abort_payload`, `fifo_wait_abort`, `sts_abort_window`, `hold_readout`), `make formal` |
| Reports equal to the C reference model, bit for bit, with the preamble CIR, the STS CIR and the payload words | every attempt | every scored attempt of the `ci` set and of the measurements | `make test` |
| Payload of 127 octets at 16 pulses per bit after a 4,096-pulse STS, four-path channels, 36 to 40 ppm of either sign with drift (review R7) | at least 99% received | 20 of 20, every report equal to the model | `make measure-pld` |
| Line and branch coverage of `rtl/` over `make test` | 90% each, per unit | every unit passes, 99.4% of lines and 97.7% of branches in total, lowest unit `trn_pac` branches at 95.7% | `make coverage` |
| Cover points of the test plan | every point hit | 67 of 67 over the `ci` set | `make cover-points` |

## Formal proofs

`make formal` runs nine SymbiYosys proofs at full RTL size, each with a cover task that reaches its targets. All are unbounded (k-induction, or PDR for SEC-DED):

| Proof | Property |
| --- | --- |
| `trn_seq_fifo` | Output FIFO order and data |
| `trn_seq_writer` | The report writer pushes only with room in the FIFO |
| `trn_seq` | No attempt starts while one is open or its report is being written, every stop hands over exactly one report with one last word, re-arm within 26 cycles of the outcome (9 after the last word is written), abort to idle in 2 cycles, `pslverr` only with `pready`, the specified wait states, the stream signals held while `m_axis_tvalid` is high and `m_axis_tready` low, and the window-read time-out and second launch unreachable |
| `trn_seq_fsm_abort` | Abort bound of the frame state machine |
| `trn_secded` | Every single-bit error of a word corrected and every double-bit error detected |
| `trn_pac_leak` | Every leaky search update exact and below the saturation bound, for any search length, and pass 0 of every search origin, and only that pass, written without a read, with restarts at any allowed time and origin |
| `trn_pac_ports` | The CIR read ports never share a bank or meet the pipeline, and the window is answered within 6 cycles |
| `trn_pac_hold` | While the CIR is held, the accumulator stays in search, the committed set does not change and every lane writes the other set |
| `trn_pld_vit_trace` | Traceback schedule of the Viterbi decoder and its progress bound |

Each property is also written as concurrent SVA in the bound checkers and runs in every simulation. `doc/verification.rst` gives the assumptions, times and the SVA of each.

## Synthesis, layout and gate level

Each unit was synthesized alone with `make synth SYN_TOP=unit` (`trn_acq`, `trn_pac`, `trn_sts` and `trn_seq` on the previous release, the others on the one before it, on RTL that this release shares), which reads the whole synthesis list and keeps the unit, and timed at the slow corner against `syn/trn_rx.sdc` before placement.

| Unit | Cells | Worst setup slack | Worst hold slack before layout |
| --- | --- | --- | --- |
| `trn_fe` | 53,219 | +299.9 ps | -7.7 ps |
| `trn_acq` | 168,383 | +690.5 ps | -7.7 ps |
| `trn_pac` | 96,303 | +942.7 ps | -7.7 ps |
| `trn_sts` | 155,154 | +1,302.4 ps | -7.7 ps |
| `trn_fpt` | 65,167 | +1,322.0 ps | +9.5 ps |
| `trn_pld` | 45,290 | +1,112.2 ps | -7.7 ps |
| `trn_seq` | 33,584 | +1,592.9 ps | +5.1 ps |

Before placement the clock is ideal, and the port delays count from the clock pin of one of the unit's own flops, as in the layout. The negative hold slack lies on the paths from input ports straight into flops, where an input may change 32 ps after the clock while the flop holds it for its slow-corner hold time and 25 ps of uncertainty. The layout's hold repair adds that delay. The worst setup paths of `trn_fe` and `trn_acq` run from input ports, whose maximum delay is 673 ps after the reference flop's clock, into the drift accumulator and the threshold gain.

`make synth` of the whole block was not run on this release. Its last run, on the RTL before the carrier, first-path and false-SFD changes and under the earlier constraints (a port minimum input delay of 550 ps and a hold uncertainty of 50 ps), gave 581,717 cells and 85,831 um^2 and a worst setup slack of +995.4 ps. Its timing does not check the release of the reset, because the reset net is not buffered before placement. Each unit's layout checks it instead, where `rst_n` is an input timed by the recovery and removal checks of every reset flop.

The layout (`make pnr`) runs the stock OpenROAD flow unit by unit from one config and SDC, because the block is far past 40,000 cells, and `scripts/pnr_check.py` reads each run. On the previous release `trn_fe`, `trn_fpt` and `trn_seq` were laid out with `make pnr UNITS=<unit> CORES=4`, one at a time, on RTL that this release shares. `trn_pld` was laid out twice on the release before it with the same RTL and constraints, the second time with the hold repair margin raised from 10 ps to 30 ps:

| Unit | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted nets |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `trn_fe` | 63,431 | 7,740 um^2 | +92.6 ps | +40.8 ps | +980.4 ps | +20.5 ps | 0 | 0 |
| `trn_fpt` | 70,206 | 8,843 um^2 | +525.1 ps | +56.2 ps | +1,626.1 ps | +22.5 ps | 0 | 0 |
| `trn_seq` | 41,215 | 5,343 um^2 | +1,001.2 ps | +55.1 ps | +1,633.5 ps | +18.0 ps | 0 | 0 |
| `trn_pld`, margin 10 ps | 47,945 | 6,345 um^2 | +955.8 ps | +22.6 ps | +1,681.9 ps | -11.9 ps | 0 | 0 |
| `trn_pld`, margin 30 ps | 51,301 | 6,589 um^2 | +938.7 ps | +60.5 ps | +1,672.3 ps | -4.0 ps | 0 | 0 |

`trn_fe`, `trn_fpt` and `trn_seq` route every net with no router DRC violation and meet setup and hold at both corners, so each passes its check. Detail routing of `trn_fe` and `trn_fpt` peaked at about 16 and 19 GB. The two `trn_pld` runs route every net with no router DRC violation, and no port path fails at either corner. Both miss hold at the fast corner on the pins of the survivor register file macro, whose hold time is 50 ps: 76 endpoints (write data, write and read address) down to -11.9 ps in the first run, and 2 read address bits at -4.0 ps in the second, so both fail their check. The hold repair works on the parasitics estimated after global routing, and on these macro pins the extracted parasitics of the detailed routes come out more than 30 ps worse. The second run inserted 3,947 hold buffers after clock tree synthesis and 371 after global routing. Detail routing took 67 and 39 minutes and 15.0 and 15.3 GB.

This release changes the accumulator RTL (`trn_pac`), whose synthesis figures above are of the previous release and were not taken again. The other units' RTL is unchanged, so their figures stand. `trn_acq`, `trn_pac` and `trn_sts` have no routed result. On the previous release `make pnr UNITS=trn_pac` placed the unit (117,079 instances after clock tree synthesis, no signal net over 200 pins) and finished global routing, but detail routing ran out of the machine's 23 GB twice, at 4 and at 2 threads, because the router's memory grows with the share of the first iteration done, not with its threads. On this release `make pnr UNITS=trn_sts CORES=4` ran with a 40 GB swap file added to the machine, which was later raised to 56 GB. The unit (155,154 cells after synthesis, 214 macros) was placed and globally routed with a worst setup slack of +280 ps at the slow corner and no negative slack. Detail routing took 1 h 42 min for its first iteration, peaking at 23.7 GB resident and about 52 GB of virtual memory, and ended it with 96,363 violations. The next iteration, slowed by paging, had reached 70,957 violations at 70% after about 1 h 30 min when the run was stopped, because it could not finish in the time left. No routed result of `trn_sts` exists, and no timing after detail routing was taken.

`make gate` was not run on this release. On an earlier release it was run unit by unit, each unit's module taken from the netlist of `make synth` among the RTL of the other units. Every unit netlist left reset from X in Icarus with `pready`, `pslverr`, `m_axis_tvalid`, `m_axis_tlast`, `irq` and `rf_gain` known from the fourth cycle of reset, and passed one clean frame (case `gate_clean`) in Verilator with its report equal to the model. The whole netlist was not simulated, because its Icarus compile passed 7 GB of memory.

## Known issues

Each line is a missed target, a failing test that stays in the suite, a feature not built yet, or a weakness found by reasoning or a probe. The failing tests are listed in `dv/known_failures.txt`, so they run and report but do not fail `make test`.

- Acquisition misses its detection target: 23.0% (46 of 200) at 15 dB accumulated SNR (`make measure-acq`), against 47.0% for an ideal noncoherent detector that sums all 32 symbols of the same frames with the pulse known, at the same 1% false-alarm rate. That is one frame fewer than the 47 of 200 that the search detected before the preamble test existed. Weak candidates now pass untested, so 1 of 200 noise-only windows gives a false acquisition, where the previous release gave none. At 0 dB per symbol no noncoherent detector can reach 99% (see the detector calculation in `doc/verification.rst`). None of the detected frames is received at this SNR.
- First-path accuracy misses its targets as counted (`make measure-timing`): 199 of 200 frames give a timestamp (frame 199 at +40 ppm ends in the STS quality error), with 3.58 cm RMS against the truth, and the RMS difference from the floating-point model is 2.13 cm against 1 cm. One frame differs by more than a quarter sample, through a carrier residual that turns its CIR by 55 degrees over the committed passes. The fixed-point rules on the block's own CIR differ from the floating-point rules by 0.13 cm, so the rest of the difference lies in the CIR that the block accumulates (quantization, AGC, drift correction) and is not split further (`doc/verification.rst`). This is the second attempt at these figures.
- Sequence integrity meets its targets at the timing operating point, but the clean-frame target is missed in the further rows at 20 dB spread over all 32 preamble symbols, almost all by SFD timeouts and preamble quality errors at 2.5 dB less per symbol (see Measured results, `make measure-sts`). Both figures are below those of the previous release (26.5% and 40.0%) and above those measured before the preamble test and check existed (24.0% and 32.5%).
- The path test lets through early copies at a high signal level: with an STS peak-to-noise ratio above about 90, 12 of 100 copies 16 samples ahead on one path and 1 of 100 3 m copies in multipath passed (`make sweep-sts`). The cross terms of the pulses with the channel are real multiples of the channel tap and exceed three times their mean far more often than the complex noise that `PATH_MULT` was set from, and a path tap pair that straddles two rows of different level is judged against their joint mean. A copy that leads by the reset `PATH_LIMIT` of two samples (0.6 m) or less is not flagged (38% at 0.6 m in `sweep_sts_early_copy_lead`).
- 4 of 200 carrier estimates at 36 to 40 ppm leave a residual outside the plus or minus 20 kHz pull-in range (2.0%, `make measure-cfo`), all still received. The pull-in range is 2.8 times the 7.2 kHz RMS estimate error at 8 dB per symbol, short of three times. It is limited by the accumulator sending no tracking event for a pass that is neither a clear +1 nor a clear -1, which the front-end specification states. This is the second attempt at the pull-in range.
- The reset `CORR` of 0.5625 trades an SFD miss rate of about 0.1% at the timing operating point against an early declaration when gain steps erase three SFD symbols (a modelled 6.2% of such frames lose the SFD). A one-symbol reference that the following passes reject is not replaced, so a first coherent pass far off in phase holds back the commits.
- `make pnr`: `trn_fe`, `trn_fpt` and `trn_seq` route clean at both corners. The `trn_pld` layout of an earlier release, on RTL that this release shares, routes every net with no DRC violation and meets every port path, but misses hold at the fast corner by 4.0 ps on two read address pins of the survivor register file macro, after two attempts (-11.9 ps on 76 macro pins with a hold repair margin of 10 ps, -4.0 ps on 2 with 30 ps). The repair works on the parasitics estimated after global routing, which on these macro pins come out more than 30 ps better than the extracted parasitics of the detailed routes. `trn_acq`, `trn_pac` and `trn_sts` have no routed result, so release 1.0 is not declared. Detail routing of `trn_pac` ran out of the machine's 23 GB at 4 and at 2 threads, and that of `trn_sts`, with swap added, was stopped in its second iteration with 70,957 violations after 3 h 10 min (see Synthesis, layout and gate level).
- `make synth` of the whole block and `make gate` were not run on this release. The hold path from the Viterbi decision flops into the survivor register file, -2.3 ps in the last whole-block run, is met in the `trn_pld` layout, where the register file misses hold only on two read address pins (above).
- `make gate` simulated each unit's netlist among the RTL of the others, not the whole netlist, which passed 7 GB in Icarus.
- Every unit's ports are timed from the clock at one of the unit's own flops (`-reference_pin` in `syn/trn_rx.sdc`), which assumes that the tree above the units gives every unit's flops the clock at one time within the 25 ps hold uncertainty. No layout of the whole block has checked that assumption.
- The recovery target is still missed in some draws after a frame that fails while its STS is still on the air (`make measure-recovery`). With the reset settings the next frame is missed in 0 of 40 draws at 1,500 samples after the last STS pulse and at 8,000 samples, but in 1 of 40 at 14,000 samples, where a weak candidate on the decaying sums just after the STS passes untested, is not checked and holds the attempt for 45 passes until the SFD timeout. At 1,500 samples it is missed in 2, 2, 1 and 4 of 40 draws with `ACQ_CFG.CFO_SYMBOLS` 1, 2, 4 and 15, where candidates on the STS and the attempts re-armed after them still hold the search while the next preamble passes, and in 7 of 40 at a pulse peak of 2.5 ADC steps, where the STS gives weak candidates (design review C3). The figure with `CFO_SYMBOLS` 2 is one draw worse than with the preamble check of the previous release (1 of 40), and the others are equal to it. This is the fourth attempt at this figure, and the cases `next_frame_after_sts_cfo1`, `next_frame_after_sts_low` and `next_frame_after_decay_14000`, which replay the missed draws, fail and stay in the suite.
- Weak candidates (largest sum below four times the floor) pass untested and get no preamble check, because at that level no test over a few symbols tells a preamble from the STS. On the STS with S = 4 a little above the noise, or on the decaying sums after a signal, such a candidate holds the attempt until `SFD_CFG.TIMEOUT` (design review C3). A weak noise candidate also keeps a preamble whose peak lies within 16 positions of it from replacing it, and its CIR is then centred away from the path (design review C7).
- Four of the eight mutant equivalence proofs use eqy (M007, M009, M029, M032). M001, M010, M028 and M030 keep SymbiYosys miters, because each holds only under an invariant that ties the two copies' states together, an input bound or a first-cycle difference that eqy's partitions cannot express, and mcy was not tried. The M001 proof shows the outputs equal from the second cycle after every reset, not in the first, where the mutant's `d_s3` differs before any attempt can start. The M028 proof assumes that the matched filter index steps by 0 or 3 samples a cycle, which the port checker of the top-level testbenches asserts in every top-level run but no proof shows.
- CIR RAM set ownership inside the accumulator is proved only for the lanes issued while the CIR is held and for the port readers. The writes still in flight when a hold starts, the set that coherent passes write and the switch of the port set are checked in simulation only. The one-report-per-attempt property is composed of three proofs, not one end-to-end property.
- The payload has no measured bit-error rate, because the requirements set no payload target, and the reset soft-bit scale (`PLD_CFG.SOFT_SHIFT` 3) is reasoned from an assumed noise level. The decoder's rule that the end step must come before the soft pair of step 79 is checked by an assertion and not enforced in the RTL.
- The forced-event cases (`err_meet_*`) are checked against the priority table and the zero fields only, because the model has no such inputs. The RAM-error attempts of `ram_double_ports` are checked for their code, state and zero fields only, because the model sees neither the search nor the first-path read of a planted word. No cover point or test has an STS window read meeting the first-path unit's STS row reads.
- No top-level frame set takes an early slip at the start of the first test pass; only a model self-test case and the CIR RAM bench do.
