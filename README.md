# Trnava-UWB receive baseband

Trnava-UWB is the receive baseband of an impulse-radio UWB ranging chip, one instance per receive chain. It takes three complex 6-bit ADC samples per cycle at 332.8 MHz (two samples per chip at 499.2 MHz), acquires a ternary-coded preamble, accumulates a 1,024-tap channel impulse response (CIR) in SEC-DED protected RAM, detects the start-of-frame delimiter, finds the first path to 1/64 sample and reports every receive attempt over AXI4-Stream. Registers and the CIR are on APB4.

```
 adc 3 x 6b I/Q --> trn_fe --3 x 8b I/Q--> trn_acq --3 x MF out--> trn_pac --> CIR RAM (8 x 256 x 64, SEC-DED)
 rf_gain <------   DC, gain, AGC,          127-tap ternary MF,       search sums, coherent passes,
                   NCO, 3 CORDICs,         pulse filter, per-pass    gain rescale, slips, symbol metric,
                   tracking, drift         threshold, carrier est.   SFD detector
                        ^                        |                         |
                        +---- NCO load, tracking, AGC freeze --------------+
                                                                           v
 APB4 <------> trn_seq: registers, frame state machine, report writer <-- trn_fpt: first path, timestamp
                  |
                  +--> AXI4-Stream reports, irq
```

## Features

These work in this release and are tested at the top level against the bit-exact C reference model:

- Front end: per-sample DC removal, digital gain with clip counting, AGC with hold-off, settling delay, gain-step tags and freeze and a window of at least one symbol, NCO with three pipelined CORDIC derotators, second-order carrier tracking loop with gains stepped from wide to narrow and a frequency limit, sample-clock drift slips and the drift fraction at every pass start, NCO phase capture at the middle STS pulse.
- Acquisition: 127-tap ternary matched filter at three samples per cycle for S = 4 and 16, a (1, 2, 1) pulse filter before the search magnitude, leaky noncoherent search sums with a threshold per pass from a clipped noise floor and a table of the noise-only distribution at that pass, two-pass confirmation, carrier estimate from quarter-symbol and symbol-to-symbol products.
- Preamble accumulator: eight single-port RAM banks with SEC-DED, a 12-cycle read-modify-write pipeline at three taps per cycle, search and coherent ping-pong modes, commit or discard per pass, pending gain scale and pending slip, level measurement after a gain step or a level drop, symbol metric on a peak window around the acquisition peak, SFD detection with erasures, SFD timeout, false-SFD check, rescale pass.
- Sequence unit: iterative AES-128 in counter mode under the key and counter of each attempt, with the shadow set and its fresh flag behind `STS_COMMIT`, the 256-tap STS window with 48 sign-weighted complex accumulations per cycle, drift slips at sample level, a carrier tracking error per 128-pulse block, and the STS CIR window at 0x1000.
- First path: noise estimate, leading-edge search, parabolic interpolation to 1/64 sample (exactly invariant to integer scaling of the CIR), preamble timestamp with antenna delay and the fractional drift correction, preamble quality test (`TRN_ERR_PRE_QUALITY` below `FP_QUALITY`).
- STS first path and cross-check: the first-path rules on the STS CIR, the STS timestamp, and the STS quality and path mismatch errors, with report words 10 to 15 and the NCO phase at the middle STS pulse.
- Sequencer: APB4 registers, arm, automatic re-arm, abort, CIR hold, the acquisition timeout, SFD timeout, false SFD, RAM error, CIR-held and aborted outcomes with a fixed priority, one report per attempt, a separate report writer and a two-packet output FIFO, level interrupt.

Not built yet: the payload decoder. Its report fields read as zero and its error codes never occur.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, `rtl/include/` localparam files, `rtl/trn_rx_sim.f` and `rtl/trn_rx_syn.f` file lists |
| `dv/` | C reference model (`dv/model`), frame generator and NumPy timing model (`dv/gen`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/checkers`), test cases (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | Specification in reStructuredText: `design.rst`, `interface.rst`, `frame_format.rst`, one file per unit, `verification.rst`, `design_review.rst` |
| `syn/` | Synthesis, timing and layout setup for the OpenROAD flow on ASAP7 |

## Running

The test command is:

```
bash .ci/run
```

It installs the Python packages it needs into `build/venv`, checks the tools, runs `make lint test elab` and then `make mutants`, and fails when any of them fails. You can run each target alone. These times were taken one target at a time on a machine of 8 cores shared with other jobs:

| Target | Runs | Time |
| --- | --- | --- |
| `make lint` | Verilator and slang on the shipped builds | 2.4 min |
| `make test` | unit benches, model checks, the top-level `ci` set and the three 200-frame measurements | not timed on this release |
| `make elab` | Yosys elaboration checks | 3.2 min |
| `make mutants` | 34 one-line RTL faults, each against its own test, four at a time | about 1 min per threshold table row, 3 to 7 min per CIR RAM row, 10 to 11 min per top-level row, and 7 min of baseline builds, not yet timed as a whole |

`make synth` synthesizes the full design and times it at the slow corner, and `make pnr` runs the OpenROAD flow unit by unit.

## Measured results

Every figure below was measured on this release with the make target named beside it. The targets are those of the customer requirements.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Preamble detection, 200 frames of 32-symbol preambles at 15 dB accumulated SNR | at least 99% | 23.5% (47 of 200), against 47.0% for an ideal noncoherent detector on the same frames (1.10 dB loss) | `make measure-acq` |
| False acquisition, 200 noise-only windows of equal length | at most 1% | 0.5% (1 of 200) | `make measure-acq` |
| Preamble first-path RMS error at 20 dB CIR peak-to-noise, multipath, up to 40 ppm, every frame counted | at most 5 cm | missed: 5 of 200 frames give no timestamp and one reports success 6.1 km late (437 m RMS over 195), 4.05 cm over the other 194 | `make measure-timing` |
| Same frames against the floating-point NumPy timing model | within 1 cm RMS | 7.55 cm over those 194 (2.53 cm without two frames whose leading-edge decisions differ) | `make measure-timing` |
| Sequence integrity, wrong key, 200 frames at 20 dB preamble CIR peak-to-noise, multipath, up to 40 ppm | at least 99% flagged | 72.0% (144 of 200), every frame that reaches the STS check, the other 56 end in preamble errors | `make measure-sts` |
| Sequence integrity, early preamble copy 3 m ahead, 200 frames as above | at least 99% flagged | 72.0% (144 of 200), every frame that reaches the STS check | `make measure-sts` |
| Sequence integrity, clean frames as above | at most 1% flagged | 44.5% (89 of 200), from the STS peak-to-noise test of a 1,024-pulse STS at this level | `make measure-sts` |
| Sequence integrity, clean frames with a 4,096-pulse STS at 36 to 40 ppm | at most 1% flagged | 0.5% (1 of 200) | `make measure-sts` |
| Timestamp moves by exactly 64 per sample of delay, noise-free frames, AGC and carrier offset on | every frame | 170 of 170 delayed frames | `make test` (case `one_sample_200`) |
| Re-arm after every error path | within 64 cycles | 14 to 18 cycles | `make test` (cases `rearm_errors`, `rearm_fifo_room`) |
| Abort to idle, every state | within 16 cycles | 4 cycles | `make test` (cases `abort_states`, `fifo_wait_abort`) |
| Reports equal to the C reference model, bit for bit, with the preamble CIR and the STS CIR | every attempt | every scored attempt of the CI set and the measurements, except the STS window of two early-copy frames of `make measure-sts` | `make test` |

`make synth` maps the full-size design to ASAP7 with the RAM macros and times it at the slow corner against `syn/trn_rx.sdc` (332.8 MHz):

| Unit | Cells | Area (um^2) |
| --- | --- | --- |
| `trn_fe` | 48,131 | 6,267 |
| `trn_acq` | 160,316 | 24,744 |
| `trn_pac` | 91,989 | 18,023 |
| `trn_fpt` | 28,797 | 3,682 |
| `trn_seq` | 28,987 | 4,039 |
| Total | 358,226 | 56,756 |

The worst setup slack is +1,034 ps and the worst hold slack +16.9 ps. Before placement only data pins are timed, because the reset net is not buffered yet. The first full run had a worst setup slack of -266.9 ps, with every failing path in the SFD correlation sum of `trn_pac`, a chain of 16 additions in one stage. That sum is now a balanced tree over registered pattern coefficients.

The layout (`make pnr`) runs the stock OpenROAD flow unit by unit from one config and SDC, because the design is far past 40,000 cells. It was not run on this release.

## Known issues

Each line is a missed target, a failing test that stays in the suite, a feature not built yet, or a weakness found by reasoning or a probe. The failing tests are listed in `dv/known_failures.txt`, so they run and report but do not fail `make test`.

- Acquisition misses its detection target: 23.5% at 15 dB accumulated SNR (`make measure-acq`), against 47.0% for an ideal noncoherent detector that sums all 32 symbols of the same frames with the pulse known, at the same 1% false-alarm rate. At 0 dB per symbol no noncoherent detector can reach 99% (see the detector calculation in `doc/verification.rst`). Only 14 of the block's detections come early enough for coherent accumulation to start within the preamble, and none of the detected frames is received, because at this SNR the attempts end in an SFD timeout after the carrier estimate.
- First-path accuracy misses its target: at 20 dB CIR peak-to-noise, 5 of 200 frames end in 3 SFD timeouts and 2 false SFDs, and one frame misses its SFD and reports success with a false SFD in the STS, 6.1 km late (`make measure-timing`). The other 194 give 4.05 cm RMS against the truth, and 7.55 cm against the NumPy model, 2.53 cm without two frames whose leading-edge decisions differ (the split is in `doc/verification.rst`).
- A frame whose carrier residual is outside the pull-in range can still report success with a wrong timestamp: one frame of `carrier_residual_sweep_8db` at +54 kHz gives `OK` three symbols early.
- The carrier loop pulls in plus or minus 20 kHz in 99% of frames at 8 dB per symbol, about twice the 9.5 kHz RMS error of the carrier estimate there, short of the three times asked for. At 5 dB per symbol only a residual near zero converges in 99% of frames (the table in `doc/fe.rst`, from a pass-level model).
- `level_drop_late` fails: a 10 dB drop of the channel level that the AGC does not step on, in the second-last preamble symbol, is measured only after three weak passes, so the SFD symbols before it count at the old level and the attempt ends in an SFD timeout. A drop earlier in the preamble, with or without a gain step, is measured and passes (`gain_step_single`).
- Sequence integrity misses its targets (`make measure-sts`): 72.0% of wrong-key and of early-copy frames are flagged, every one that reaches the STS check, while the other 28% end in preamble errors first, and 44.5% of clean frames are flagged by the STS peak-to-noise test, because a 1,024-pulse STS at 20 dB preamble CIR peak-to-noise lies near `PNR_MIN_S`. Two early-copy reports differ from the model in their STS fields, and the bound checker of the cross-check fires on preamble quality errors (`noise_forced_acq`).
- Not built: the payload decoder, so the length and CRC errors never occur.
- The STS timestamp is corrected for whole drift slips only, and the sequence-integrity figures of `make measure-sts` have not been measured with the cross-check yet.
- Not covered by a test yet: two instances on one signal with the NCO phase correction, the 64-cycle re-arm after a CIR-held error, a window readout during search, and the 62 ms saturation point of a search left running (2 ms are simulated).
- The design has about 358,000 cells at synthesis, most of them in the matched filter (delay line and quarter trees), which is large for a layout, and its timing is known only before placement.
- `make pnr` was not run, so there is no routed result, no fast-corner hold figure and no gate-level run of the synthesized netlist from X.
- `make mutants` runs in CI, but the 34 rows were run only in parts while the RTL was landing, and no part ran through simulation on the final RTL. Every row that was run passed on the RTL it was run on (see `doc/verification.rst`). The table was committed after the first run of its first 29 rows, and 11 rows were later re-pointed to the tests that kill them. The rows drawn since then were committed before their first run: M031 for a moved line, M032 to M035 for the sequence unit, and M036 to M039 for rows whose lines are gone (see the mutant section of `doc/verification.rst`).
- The coverage and formal targets are not set up yet. They start once every unit runs at the top level.
