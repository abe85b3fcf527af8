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

## Features

These work in this release and are tested at the top level against the bit-exact C reference model:

- Front end: per-sample DC removal, digital gain with clip counting, AGC with hold-off, settling delay, gain-step tags and freeze and a window of at least one symbol, NCO with three pipelined CORDIC derotators, second-order carrier tracking loop with gains stepped from wide to narrow and a frequency limit, sample-clock drift slips and the drift fraction at every pass start, NCO phase capture at the middle STS pulse.
- Acquisition: 127-tap ternary matched filter at three samples per cycle for S = 4 and 16, a (1, 2, 1) pulse filter before the search magnitude, leaky noncoherent search sums with a threshold per pass from a clipped noise floor and a table of the noise-only distribution at that pass, a restart of the pass statistics after an AGC up step, two-pass confirmation, carrier estimate from symbol products at lags 1, 2, 4 and 8.
- Preamble accumulator: eight single-port RAM banks with SEC-DED, a 12-cycle read-modify-write pipeline at three taps per cycle, search and coherent ping-pong modes, commit or discard per pass, pending gain scale and pending slip, level measurement after a gain step or a level drop, symbol metric on a peak window around the acquisition peak, SFD detection with erasures, SFD timeout, false-SFD check, rescale pass, drift sums for the timestamp.
- Sequence unit: iterative AES-128 in counter mode under the key and counter of each attempt, with the shadow set and its fresh flag behind `STS_COMMIT`, the 256-tap STS window with 48 sign-weighted complex accumulations per cycle, drift slips at sample level, a carrier tracking error per 128-pulse block, and the STS CIR window at 0x1000.
- First path: noise estimate, leading-edge search, parabolic interpolation to 1/64 sample (exactly invariant to integer scaling of the CIR), preamble timestamp with antenna delay and the fractional drift correction, preamble quality test (`TRN_ERR_PRE_QUALITY` below `FP_QUALITY`).
- STS first path and cross-check: the first-path rules on the STS CIR, run by the preamble engine after the preamble CIR, the STS timestamp with its own fractional drift correction, the STS quality error (peak-to-noise, amplitude per pulse against the preamble, stale key and counter) and the path mismatch error, report words 10 to 15 with the NCO phase at the middle STS pulse.
- Payload: finger weights from eight preamble CIR taps around the first path, read while the STS runs, payload pulse positions that follow the drift slips, 4-bit soft bits for bursts of 1, 2, 4, 8 and 16 pulses, a decision-directed carrier tracking error per group of at least eight pulses, a K = 7 Viterbi decoder with 64 add-compare-select units, 10-bit modulo path metrics and windowed traceback in blocks of 16 steps through a 128 x 64 register file, the length check, CRC-16-CCITT and a 127-octet buffer that the report writer reads.
- Sequencer: APB4 registers with a C register header (`sw/trn_rx_regs.h`), arm, automatic re-arm, abort, CIR hold, every outcome code of the specification with a fixed priority, a payload state, one report per attempt, a separate report writer that appends the payload octets and checks FIFO room for each packet's own size, a two-packet output FIFO, level interrupt.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, `rtl/include/` localparam files, `rtl/trn_rx_sim.f` and `rtl/trn_rx_syn.f` file lists |
| `dv/` | C reference model (`dv/model`), frame generator, NumPy timing model and detector calculation (`dv/gen`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/checkers`), test cases (`dv/tests/cases`), formal proofs (`dv/formal`), mutant table (`dv/mutants`) |
| `doc/` | Specification in reStructuredText: `design.rst`, `interface.rst`, `frame_format.rst`, one file per unit, `verification.rst`, `design_review.rst` |
| `syn/` | Synthesis, timing and layout setup for the OpenROAD flow on ASAP7 |
| `sw/` | C register header `trn_rx_regs.h`, written by hand from the register table of `doc/interface.rst` |
| `scripts/` | Elaboration check, file-list reader, constant-table generators, mutant draw, re-point and run scripts |

## Running

The test command is:

```
bash .ci/run
```

It installs the Python packages it needs into `build/venv`, checks the tools, and runs five make targets in this order. It prints the time each target took and fails as soon as one of them fails.

| Target | Content | Time |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on the common cells and on the simulation and synthesis builds | 43 s |
| `make test` | The suites of `dv/suites.txt`: model self-test, AES polarity and payload coding checks, register header check, unit benches (SEC-DED, RAM wrappers, matched filter, CIR RAM pipeline, AES, threshold table, Viterbi decoder), the `ci` set, the two-chain bench and the four measurements of the top-level testbench | 23.0 min |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops and undriven or multiply driven nets | 23 s |
| `make formal` | SymbiYosys proofs of the output FIFO, the Viterbi traceback schedule and the abort bound, each with a cover task | 68 s |
| `make mutants` | Every row of the mutant table against its own test in a copy of the repository, with the equivalence proofs of the rows that survive | 14.8 min for 38 rows, four at a time |

These times come from one run of `.ci/run` on a clean clone of this release with an empty `HOME`, on an otherwise idle machine of 8 cores, 40.5 min in all. `make test` ended 330 passed, 0 failed, with the listed known failures reported, and `make mutants` ended 38 passed, 0 failed: 29 killed, 7 proved equivalent and 2 waived (M002, M028). You can run each target alone. `make measure-acq`, `make measure-timing`, `make measure-sts` and `make measure-pld` run one measurement each, `make synth` synthesizes the full design and times it at the slow corner, and `make pnr` runs the OpenROAD flow unit by unit. `doc/verification.rst` describes every suite and case.

## Measured results

Every figure below was measured on this release with the make target named beside it. The targets are those of the customer requirements.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Preamble detection, 200 frames of 32-symbol preambles at 15 dB accumulated SNR | at least 99% | 23.5% (47 of 200), against 47.0% for an ideal noncoherent detector on the same frames (1.10 dB loss) | `make measure-acq` |
| False acquisition, 200 noise-only windows of equal length | at most 1% | 0.5% (1 of 200) | `make measure-acq` |
| Preamble first-path RMS error at 20 dB CIR peak-to-noise, multipath, up to 40 ppm, every frame counted | at most 5 cm | missed as counted: 193 of 200 frames give a timestamp, with 4.06 cm RMS against the truth. Of the others, 3 end in SFD timeouts, 2 in false SFDs, 1 in the STS quality error and 1 in a path mismatch | `make measure-timing` |
| Same frames against the floating-point NumPy timing model | within 1 cm RMS | 7.57 cm over the 193 frames | `make measure-timing` |
| Sequence integrity, wrong key, 200 frames at 20 dB preamble CIR peak-to-noise, 1,024-pulse STS, multipath, up to 40 ppm | at least 99% flagged | 72.0% (144 of 200), every frame that reaches the STS check and each by the STS quality error (STS peak-to-noise 2.25 to 3.69 at the 1st and 99th percentiles, against `PNR_MIN_S` 4.0), while the other 56 end in preamble errors | `make measure-sts` |
| Sequence integrity, early preamble copy 3 m ahead, 200 frames as above | at least 99% flagged | 72.0% (144 of 200), every frame that reaches the STS check | `make measure-sts` |
| Sequence integrity, clean frames as above | at most 1% flagged | 4.5% (9 of 200: 8 STS quality, 1 path mismatch), while 59 end in preamble errors before the STS check | `make measure-sts` |
| Sequence integrity at the timing operating point (20 dB over the 18 committed symbols, reset `SFD_CFG`), wrong key, early copy 3 m ahead | at least 99% flagged | 98.5% (197 of 200) and 97.5% (195 of 200), every frame that reaches the STS check | `make measure-sts` (`_cir20` sets) |
| Sequence integrity at the timing operating point, clean frames | at most 1% flagged | 1.5% (3 of 200, all path mismatches) | `make measure-sts` (`measure_sts_clean_cir20`) |
| Sequence integrity, wrong key with a 4,096-pulse STS, sets as the first three rows | at least 99% flagged | 67.0% (134 of 200), every frame that reaches the STS check, while 66 end in preamble errors | `make measure-sts` |
| Sequence integrity, clean frames with a 4,096-pulse STS at 36 to 40 ppm | at most 1% flagged | 0.5% (1 of 200), while 84 of the 200 end in preamble errors before the STS check | `make measure-sts` |
| STS timestamp with the drift correction, 4,096-pulse STS at -40, -25, +25 and +40 ppm | within 3 cm of the truth | -0.44, +0.78, +0.16 and -1.44 cm | `make test` (case `sts_drift_timestamp`) |
| First-path tap phase of two chains on one signal, detected 5 to 9 symbols apart, corrected by the NCO phase of report word 14 (review R6) | the channel phase difference within 2 degrees | within 0.03 to 0.44 degrees (up to 167 degrees off uncorrected) | `make test` (`make -f dv/tb/Makefile dual`, case `dual_phase`) |
| Timestamp moves by exactly 64 per sample of delay, noise-free frames, AGC and carrier offset on | every frame | 170 of 170 delayed frames | `make test` (case `one_sample_200`) |
| Re-arm after every error path | within 64 cycles | 14 to 19 cycles after word 0 of the error report is valid on the stream, which is 3 cycles after the outcome with the output FIFO empty, and 18 cycles after the outcome of an acquisition timeout, also beside a 48-word payload packet, while the output FIFO has room for the report (the sequencer waits for room by design when the host holds `m_axis_tready` low, and re-arms 17 cycles after room appears) | `make test` (cases `rearm_errors`, `rearm_quality`, `hold_readout`, `rearm_timing`, `rearm_fifo_room`, `bp_payload_queue`, `pld_error_rearm`) |
| Abort to idle, every state | within 16 cycles | 2 to 4 cycles in simulation, and 2 cycles proved for every input sequence | `make test` (cases `abort_states`, `abort_edges`, `abort_payload`, `fifo_wait_abort`, `sts_abort_window`, `hold_readout`), `make formal` |
| Reports equal to the C reference model, bit for bit, with the preamble CIR, the STS CIR and the payload words | every attempt | every scored attempt of the `ci` set and of the measurements | `make test` |
| Payload of 127 octets at 16 pulses per bit after a 4,096-pulse STS, four-path channels, 36 to 40 ppm of either sign with drift (review R7) | at least 99% received, as clean frames pass the STS check | 20 of 20, every report equal to the model | `make measure-pld` |
| Viterbi decoder against the reference decoder of the model, lengths 0 to 127, Eb/N0 0 to 6 dB, 1 to 16 pulses per bit | every bit | 446 decodes bit-exact | `make test` (`make -f dv/unit/vit/Makefile run`) |

Each unit was synthesized alone on this release with `make -f syn/Makefile synth SYN_TOP=unit SYN_LIST=...` and timed at the slow corner against `syn/trn_rx.sdc` (332.8 MHz), before placement, so only data pins are timed:

| Unit | Cells | Worst setup slack | Worst hold slack |
| --- | --- | --- | --- |
| `trn_fe` | 51,734 | +439 ps | +17 ps |
| `trn_acq` | 160,236 | +497 ps | +17.2 ps |
| `trn_pac` | 94,841 | +848 ps | +17.2 ps |
| `trn_sts` | 155,100 | +1,297 ps | +17.2 ps |
| `trn_fpt` (one engine for both CIRs, with the cross-check) | 36,936 | +1,456 ps | +17.2 ps |
| `trn_pld` (the payload unit with its Viterbi decoder and register-file wrapper) | 45,620 | +946 ps | -2.3 ps |
| `trn_seq` (`SYN_LIST=rtl/seq/trn_seq.f`), with the payload state and writer | 33,846 | +1,392 ps | +28.2 ps |

`trn_acq` was synthesized before the lagged carrier estimate was merged, and `trn_pld` before its tracking groups were widened to eight pulses. The negative hold slack of `trn_pld` lies on the paths from the decision flops of the decoder into the write-data pins of the register file macro, whose hold time is 50 ps. The layout's hold repair is expected to buffer them, but `trn_pld` has not been through layout. `trn_fpt` and `trn_sts` were synthesized with the STS drift correction, and the two first-path instances that `trn_fpt` replaces took 30,474 cells each before. The full design was not synthesized on this release. The last full run, on the previous release, gave 358,226 cells for the five units then built.

The layout (`make pnr`) runs the stock OpenROAD flow unit by unit from one config and SDC, because the design is far past 40,000 cells. On this release it was run for `trn_seq` alone. Two runs stopped in clock tree synthesis, where the hold repair reached the flow's buffer limit: with the old minimum input delay of 200 ps the ports gave hold violations of 112 ps, and with a 20 ps hold margin about 5,600 endpoints still wanted buffers after every real violation was fixed. With a minimum input delay of 550 ps, which covers the five buffer levels of a unit's clock tree, and no hold margin at clock tree synthesis, placement, the clock tree and global routing completed with a setup slack of +1,134 ps and no hold violation after the repair that follows global routing. Detail routing was still running when this was written, so there is no routed result, no DRC count and no fast-corner figure yet. The per-unit synthesis figures above were taken with the old minimum input delay.

## Known issues

Each line is a missed target, a failing test that stays in the suite, a feature not built yet, or a weakness found by reasoning or a probe. The failing tests are listed in `dv/known_failures.txt`, so they run and report but do not fail `make test`.

- Acquisition misses its detection target: 23.5% at 15 dB accumulated SNR (`make measure-acq`), against 47.0% for an ideal noncoherent detector that sums all 32 symbols of the same frames with the pulse known, at the same 1% false-alarm rate. At 0 dB per symbol no noncoherent detector can reach 99% (see the detector calculation in `doc/verification.rst`). Only 14 of the block's detections come early enough for coherent accumulation to start within the preamble, and none of the detected frames is received, because at this SNR the attempts end in an SFD timeout after the carrier estimate.
- First-path accuracy misses its target as counted (`make measure-timing`): 7 of 200 frames give no timestamp (3 SFD timeouts, 2 false SFDs, 1 STS quality error, 1 path mismatch). The 193 timestamps give 4.06 cm RMS against the truth and 7.57 cm against the NumPy model, against 1 cm. Before the new search detector was merged the difference was split into about 7 cm from the leading-edge decision of two frames on a noise tap, 2.44 cm for the rest, and under 0.5 cm from ADC quantization (`doc/verification.rst`).
- At the operating point of `make measure-sts` (1,024 pulses, 20 dB spread over all 32 preamble symbols) a clean STS gives a peak-to-noise ratio of 5.7 (median) and 3.2 at its 1st percentile, while the noise-only window that a wrong key produces reaches 3.94 at its 99th percentile. The quality test alone therefore cannot flag 99% of wrong keys and at most 1% of clean frames there, whatever `STS_LIMITS` holds, and about 1.5% of the clean frames fail the path test at the reset `PATH_LIMIT` of 2 samples, at this point and at 20 dB over the 18 committed symbols alike. In those frames the STS search stops on a later path 2.5 to 3.1 samples after the preamble first path, because the first path lies below the noise threshold of the weaker STS CIR. The reset `PNR_MIN_S` is 4.0, the 99th percentile of the noise-only window (`doc/fpt.rst`).
- Sequence integrity misses its targets: 72.0% of wrong-key and of early-copy frames are flagged, every one that reaches the STS check, while the other 28% end in preamble errors first (`make measure-sts`). The frames of these sets lose more attempts in the preamble than those of `make measure-timing`: 59 of 200 clean frames, and 84 of 200 at 36 to 40 ppm, end in another error before the STS check. Their cases spread the 20 dB over all 32 preamble symbols, where `make measure-timing` spreads it over the 18 that a CIR commits, so they are 2.5 dB weaker per symbol, and they set `SFD_CFG` to 0x1028 (one SFD mismatch, 40 symbols). On the clean set, 20 dB over 18 symbols leaves 13 losses and the reset `SFD_CFG` leaves 42. At 36 to 40 ppm, 11 of 200 frames also get a carrier estimate more than 40 kHz off (up to 670 kHz), and 9 of them end in an SFD timeout.
- At the operating point of `make measure-timing` the integrity sets come closer but still miss: 98.5% of wrong-key and 97.5% of early-copy frames are flagged, with 3 and 5 frames lost in the preamble, and 1.5% of clean frames are flagged, all by the path test (`make measure-sts`, `_cir20` sets). In those clean frames the STS timestamp lies 160 to 199 units after the preamble timestamp, beyond the reset `PATH_LIMIT` of 128, because the STS first-path search stops on a later path. A 3 m copy leads by 640 units, so either a wider limit or a path test that looks for the preamble first path in the STS CIR would separate the two. Neither is specified yet.
- The carrier loop pulls in plus or minus 20 kHz in 99% of frames at 8 dB per symbol, about twice the 9.5 kHz RMS error of the carrier estimate there, short of the three times asked for. At 5 dB per symbol only a residual near zero converges in 99% of frames (the table in `doc/fe.rst`, from a pass-level model).
- `level_drop_late` fails: a 10 dB drop of the channel level that the AGC does not step on, in the second-last preamble symbol, is measured only after three passes in band, so the SFD symbols before it count at the old level and the attempt ends in an SFD timeout. A drop earlier in the preamble, with or without a gain step, is measured and passes (`gain_step_single`).
- The middle-pulse index does not include a slip in its last 2,048 positions, so the NCO phase in word 14 can be taken one sample away from the middle pulse, at most 0.12 degree off at 40 ppm.
- Not covered by a test yet: an automatic re-arm with the next key and counter committed during the re-armed search, a counter off by one over 200 frames, a first-path read and an APB window read in the same cycle, and the 62 ms saturation point of a search left running (2 ms are simulated). A window read that times out after 16 wait states, and a window read launched while such a request is outstanding, cannot be provoked from the ports and are not tested.
- The payload has no measured bit-error rate, because the requirements set no payload target, and the reset soft-bit scale (`PLD_CFG.SOFT_SHIFT` 3) is reasoned from an assumed noise level. The decoder's rule that the end step must come before the soft pair of step 79 is checked by an assertion and not enforced in the RTL.
- The forced-event cases (`err_meet_*`) are checked against the priority table and the zero fields only, because the model has no such inputs. The model's planted RAM words cover coherent and test-pass reads only, and the two-chain bench runs with the AGC off.
- `trn_fpt_engine.v` (841 lines with its ports, about 460 of logic) and `trn_pac_pass.v` are longer than about 600 lines.
- `trn_pac_norm.v` repeats the sequential divider of `trn_pac_div.v` instead of sharing it, and the matched filter and threshold table benches each carry their own reader of the threshold table listing.
- Further repetition seen and not mended: the reset branch and the attempt-start branch of `trn_fpt_engine.v` clear the same result registers (mutant rows M007 and M010 and their proofs sit on those lines), the lane offset function stands in both `trn_sts_ctrl.v` and `trn_pld_soft_pos.v`, the STS block count is clamped in both `trn_sts_ctrl.v` and `trn_pld.v`, the two-chain testbench repeats the script parser of the top-level testbench, and the top-level testbench has two tasks that place an ABORT write in a chosen cycle (`abort_at` and `abort_in`).
- `make pnr` has no routed result on this release: the `trn_seq` run had not finished detail routing, and no other unit was started. There is no fast-corner hold figure and no gate-level run of the synthesized netlist from X.
- The mutant table was committed after the first run of its first 29 rows, and 11 rows were later re-pointed to the tests that kill them. The rows drawn since then were committed before their first run: M031 for a moved line, M032 to M035 for the sequence unit, M036 to M039 for rows whose lines are gone, and M040 to M043 for the payload unit (see the mutant section of `doc/verification.rst`).
- The coverage target is not set up. `make formal` proves the output FIFO of the sequencer, the traceback schedule of the Viterbi decoder and the abort bound of the frame state machine, not the whole decoder, and the FIFO proof assumes the report writer's rule that it pushes only with room, which is asserted in simulation and not proved.
- The full design was not synthesized on this release, and no netlist was simulated (the gate-level run from X that a release needs).
