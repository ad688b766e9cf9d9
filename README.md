# Dhahran-DEMOD

An eight-channel DVB-C demodulator in SystemVerilog. Each channel takes 12-bit complex baseband at 16 Msps, runs 16- to 256-QAM at 1.74 to 6.92 MBaud and delivers its own MPEG transport stream. All channels share one time-multiplexed datapath on a single 384 MHz clock, with each channel's state swapped in from SRAM slot by slot. The reference flow is ASAP7.

```
 AXIS in (I/Q, TDEST)
   |
   v
 input FIFOs -> decimator -> AGC -> interpolator -> derotator -> matched filter -> equalizer, phase -> demapper
 scheduler      by 1, 2, 4   |      timing NCO      carrier NCO      |             rotator, slicer        |
                             |          ^           and FLL          |             and phase loop         |
                             |          |               ^            v                 |                  |
                             |          +--------- timing detector <-+                 |                  |
                             |                          +--- frequency offload --------+                  |
                             |                                                                            |
                             +-----> lock detectors -> acquisition sequencer -> loop controls             |
                                                                                                          |
   +------------------------------------------------------------------------------------------------------+
   |
   v
 frame sync -> deinterleaver -> packet store <-> RS(204,188) decoder
                                    |
                                    v
                       descrambler and output arbiter -> AXIS out (188-byte packets, TDEST, TUSER)

 APB4 <-> registers, counters, status, MER, constellation capture -> IRQ
```

## Features

What is built and runs at the top level:

- eight channels (`NUM_CHANNELS`, a power of two from 2 to 8) in fixed 48-cycle slots through one datapath, with per-stage context stores of two register sets each, drain windows, epoch gates on every stage input and loop post, and per-channel restart that leaves the other channels untouched
- input FIFOs of 64 samples per channel with a start watermark and a stated input cadence, drops and FIFO errors counted
- halfband decimation by 1, 2 or 4 with spectral inversion, a log-domain digital AGC with a built-in setpoint per order that detects a 20 dB level step on sample magnitude within 16 samples and flags the step's tokens, a decimating Farrow interpolator with its modulo-1 timing NCO, a carrier NCO and derotator with a band-edge frequency loop, a 41-tap folded SRRC matched filter with a built-in 0.15 set and one loadable set per channel
- a carrier phase loop closed at a phase rotator in the equalizer, symbol by symbol: a fourth-power detector in a wide and then a narrow gear before LMS, the decision-directed detector with LMS, and its frequency term offloaded to the derotator slowly enough that no hand-over steps phase or frequency
- a 32-tap fractionally spaced equalizer whose forward taps run in both modes, with 8 feedback taps at T in decision-feedback mode, constant-modulus and decision-directed LMS adaptation with fallback, the forward taps adapting on the error rotated back, and the slicer inside the stage
- blind acquisition in hardware: a per-channel sequencer steps AGC, timing and carrier frequency with the constant-modulus equalizer, then LMS, then frame sync, on lock detectors with hysteresis and time limits set from a front-end budget of 20,000 symbols; the timing lock detector judges every slot on its last four sub-windows of 2,048 symbols
- every loop, lock detector and the MER window hold through a flagged level step and the span of the filters behind it
- loss of signal on power at full gain or on an AGC gain risen more than a programmed margin (26 dB) above the gain held at transport-stream lock, with one restart and a wait in the AGC step until the power returns; a lasting loss of frame lock restarts a channel in its active mode
- a table-driven demapper with differential quadrant decoding, so a 90-degree carrier slip corrupts one symbol
- frame sync at every bit alignment with hysteresis and a group-index flywheel, a convolutional deinterleaver (I = 12, M = 17) that reports the packets a loss of lock discards, a per-channel packet ring, one shared RS(204,188) decoder, descrambling from a constant start state per group position, sync restoration, TEI and TUSER, and a round-robin output with per-channel credit
- an APB4 register file with staged modes, live settings and tuning, lock state per loop, sticky status with one interrupt, eight saturating counters per channel with snapshot, MER over a window of 2^N symbols that restarts at an equalizer mode change and leaves held symbols out, a 4,096-symbol constellation capture, and the constellation and coefficient tables

## Documents

- `doc/interface.rst`: ports, input cadence, output, credit, reset, restart and the outcome where requests meet
- `doc/registers.rst` and `sw/dh_demod_regs.h`: the register map with reset values and access types
- `doc/architecture.rst` and `doc/units/`: the datapath, context store, hazards and each unit, the sequencer in `units/seq.rst` and the measurements in `units/meas.rst`
- `doc/design_review.rst`: the review findings and the test that covers each
- `doc/test_plan.rst`: the testbench, the reference model and every run with its latest result
- `tools/README.rst`: which tool runs each step, and their versions

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint elab`, then `make mutants` and `make test`. The tests need Python 3 with numpy, scipy and reedsolo (`.ci/run` installs them into a virtual environment under `build/`), Verilator, slang, Verible and the tools named in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang at 8 and 2 channels, and a Verible format check |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | unit and top-level tests in parallel, closing with one "N passed, M failed" line; a listed known failure does not fail it |
| `make synth` | full-size synthesis at the ASAP7 slow corner, with flip-flop and multiplier counts |
| `make synth-margin` | the same synthesis aimed at 90% of the clock period, which shows every path within 10% of it |
| `make mutants` | the planted-fault runs of `dv/mutants/` (61 rows: 46 killed, 9 shown equivalent, 2 waived, 4 survivors held pending) |
| `make formal` | the SymbiYosys proofs of `formal/` (outside CI) |

## Measured results

Figures from the make targets named, on the eight-channel build. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once, with software writing only the mode, the ratio and the enable. Each seed of the acquisition runs changes the data, the start phases and the channel start times.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | 43.5 to 44.1 dB on all 32 acquisitions of four seeds, at the slicer over 4,096 decisions after each channel's lock, equal to the MER register over the same window | `make test-tb-closed`, `test-tb-closed-2` to `-4` |
| Transport-stream lock at the target conditions | within 50,000 symbols | 32 of 32 acquisitions; first packet after 10,653 to 33,499 symbols, two channels after one automatic restart | the same |
| The same at -4,000 ppm and -10% | as above | 32 of 32, first packet after at most 33,508 symbols, MER 42.5 to 44.3 dB, one channel after one restart | `make test-tb-closed-mirror`, `-2` to `-4` |
| Front end, channel start to LOCK.EQ_DD, at the target conditions and mirrored (the plan's budget) | at most 20,000 symbols | 61 of 64 acquisitions within 5,755 to 12,570 symbols; three timing loops without lock at the FREQ limit, front end 25,136 to 25,275 symbols after their restart | the eight runs above, collected by `make acq-table` |
| Blind pull-in over +-12% and +-4,000 ppm, 16-, 64- and 256-QAM, 1.74 and 6.92 MBaud | every channel within 50,000 symbols | 16 of 16 over two seeds, first packet after at most 24,509 symbols | `make test-tb-pullin`, `test-tb-pullin-2` |
| The same with 32- and 128-QAM | as above | 14 of 16; two 128-QAM channels miss, so not met | `make test-tb-pullin-odd`, `-odd-2` |
| Pre-RS SER in AWGN, loops closed, acquisition from reset | within 0.5 dB of theory at 1e-3 | 64-QAM +0.31 dB (95% interval +0.22 to +0.40), 256-QAM +0.44 dB (+0.35 to +0.52), about 250 errors per point at three points per order | `make test-tb-ser-closed-64`, `-256` |
| The same near the bottom of the D = 2 band with full-band AWGN | as above | 64-QAM +0.36 dB, 256-QAM +0.35 dB | `make test-tb-ser-edge-64`, `-256` |
| Pre-RS SER at the theoretical Es/N0 for 1e-3 plus 0.5 dB, loops open, no offsets (diagnostic) | at most 1e-3 | 64-QAM 4.74e-4 (131 errors), 256-QAM 6.77e-4 (187 errors, 0.24 dB from theory) | `make test-tb-ser` |
| MER, noiseless 256-QAM at 6.92 MBaud, no offsets, loops open (diagnostic) | (not the target conditions) | 38.8 to 43.2 dB | `make test-tb-mer` |
| MER register against the testbench's measure on the same symbols | within 0.3 dB | within 0.12 dB noiseless and at 30 dB Es/N0, held decisions of a level step left out, the window restarted at an equalizer mode change | `make test-tb-mer-reg` |
| 20 dB AGC level steps on locked 16- and 256-QAM channels, linear and decision feedback | no LOCK bit falls, at most 4 uncorrectable packets a step | 62 of 64 steps over two seeds; one step up drops EQ_DD, frame and stream lock (3 packets), one step down costs 8 packets, so not met | `make test-tb-agc-step`, `-agc-step-2` |
| Loss of signal, with and without a noise floor | one restart, then a wait, reacquisition within 50,000 symbols, other channels undisturbed | met: one restart each, stream back within 17,187 and 33,507 symbols of the return | `make test-tb-los`, `test-tb-los-noise` |
| Interpolator in-band error and rejection, worst over roll-off 0.11 to 0.4 and 2.05 to 4.6 samples per symbol | at most -45 dB, at least 35 dB | -48.0 dB, 48.0 dB | `make interp-study` |
| Multipliers wider than 8 by 8 | at most 96 | 78 | `make synth` |
| Flip-flops | at most 48,000 | 42,582 | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner | at least 0 | +34.8 ps, a synthesis estimate of wires, buffers and clock tree, not a layout | `make synth` |
| Setup slack with synthesis aimed at 90% of the period | every path within 10% of the period | +6.6 ps against the 90% aim, so met in the estimate | `make synth-margin` |

`make ci` (`.ci/run`) ran in a clean clone with an empty HOME in 11 to 13 minutes on eight cores (two runs): lint, elaboration and every mutant row that is not held pending passed, and `make test` passed 65 runs, with the nine failing runs of the known-issues list below. Place and route (`make pnr`) has not been run, so no figure here comes from a layout.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. Every failing run is listed in `dv/known_failures.txt` and does not fail CI.

- `test-tb-pullin-odd` and `test-tb-pullin-odd-2` fail: in each, one 128-QAM channel (1.74 MBaud, -4,000 ppm, +12%; 6.92 MBaud, -4,000 ppm, -12%) gets no EQ_DD within the front-end limit and has no packet within 50,000 symbols. The fourth-power detector's self-noise at 128-QAM is about twice its slope, so its gears are slower there, and four of eight 128-QAM acquisitions needed a restart.
- The front-end budget of 20,000 symbols is missed in 3 of 64 acquisitions at the target conditions: the timing loop had no lock at the FREQ limit, and the channel locked after one restart. Some timing loops settle on a wrong rate (17 to 30 symbols of slip per 2,048), which only a restart clears; the timing loop filter was not reworked.
- `test-tb-agc-step` and `test-tb-agc-step-2` fail: one 20 dB step up on a 256-QAM channel with decision feedback drops EQ_DD, frame and transport-stream lock with 3 uncorrectable packets, and one step down on linear 256-QAM costs 8 uncorrectable packets. In both, symbol errors run on for 230 to 340 symbols after the last held decision, while the AGC trace is bit-exact. The cause behind the AGC was not found.
- `test-tb-echo` fails: with the echo profiles the band-edge frequency loop sets LOCK.CARRIER 2 to 5% of the symbol rate away from the carrier, beyond the phase loop's pull-in, so no channel reaches EQ_DD. The echo MER in either mode and the fallback to constant modulus with echoes are therefore not shown at the top level. The model alone (`test-eq-echo`) reaches 37.7 to 38.2 dB on the long profile with decision feedback. In a scratch copy, not part of this build, a fourth-power frequency term in the phase loop's wide gear with the offload running in that gear brought four of four echo channels to transport-stream lock, one of them at 26.2 dB against the 30 dB of the equalizer note.
- `test-tb-lockdet` and `test-tb-lockdet-011` fail because the equalizer note states no false-lock or false-unlock rate for EQ_DD. Their timing and carrier counts meet the stated rates. EQ_DD rose and fell again before transport-stream lock in 14 of 31 and 7 of 23 acquisitions, which costs 500 to 1,000 symbols each time, never a restart.
- `test-eq-converge` (one of eight data sequences at -39.1 dB of a level squared against -40 dB, 256-QAM with decision feedback) and `test-eq-echo-loop` (one of eight sequences stuck at 23.8 dB, near the constant-modulus figure, with the phase loop closed on the long echo) fail in the equalizer's model runs.
- `test-tb-mode-load-long` (outside CI) fails its condition that a run without a mode change moves the MER by at most 0.05 dB: windows of 200,000 symbols still move by up to 0.09 dB, because the locked channels' MER keeps rising slowly. `test-tb-mode-load` therefore judges the 0.2 dB rule against a control run on the same samples, where the seven loaded channels decide bit for bit as without the change.
- The closed-loop SER of 256-QAM is 0.44 dB from theory, with a 95% interval reaching 0.52 dB, on one seed.
- The AGC flags a step down on the 12th to 16th low sample, so up to 15 samples before the flag are not held, and at D = 1 its correction starts only at the slot's end, 16 to 31 samples after the step. Its false-detection rate (2.3e-7 per sample on 64-QAM at 4.6 samples per symbol) and the cancel rule of a step down were measured only in models outside the repository, and `test-tb-step` does not tell the step-down rule from the earlier one. 256-QAM's peaks leave only 0.8 dB below the low level after a 20 dB step.
- The held gain of the loss-of-signal rule follows the AGC at 1.5 dB per ms while transport-stream lock holds, so at the lowest rates it can follow the noise by about 1 dB before lock falls, and two 20 dB steps within about 13 ms can raise a false loss of signal (by reasoning). A software start in the cycle of an automatic request keeps the held gain. The sequencer and the timing detector's level-step hold have no unit testbench.
- Mutants m58 and m59 (phase loop) and m66 and m67 (derotator) survive their runs and are held pending in `make mutants`: no run places a slot boundary inside a phase-loop update or a lock figure exactly on the gear's exit threshold, traces the derotator bit-exact with the offload running, or checks the carrier detector's first verdict against its count.
- Once in TRACK, a loss of timing or carrier lock alone changes nothing until frame lock falls.
- The MER unit sees only whether the equalizer is in LMS, so a change between HOLD and constant modulus does not restart the MER window.
- Probes outside the repository saw, once each and not analysed: a 128-QAM channel at 1.74 MBaud with 20.1 dB at the slicer against 38.5 dB in the MER register after its first packet, and CNT_CORR_BITS and CNT_CORR_BYTES below the model's count in a level-dip run.
- During the drift run the MER falls to 30.9 dB with no lock event or symbol error; the specification gives no MER there.
- Not run: place and route, equivalence of a routed netlist, gate-level simulation, and the 90% line and branch coverage target. The unrepaired netlist of `make synth` reports -3.8 ns (ideal clock, wide nets not buffered), which was not analysed.
- The formal proofs run outside CI, and the scheduler and back-end proofs run at reduced sizes and mostly bounded (`formal/README.rst`). Every task of `make formal` passed on this build (the context store's after its change to two register sets), but no proof reads the equalizer's phase loop, the offload, the level-step hold or the loss-of-signal wait.
- Eight mutants are shown equivalent by a Yosys miter proved with ABC or by eqy, and one (m15) by a SymbiYosys invariant and the arithmetic that follows from it, instead of eqy or mcy throughout. The proof front end reads some unpacked arrays of registers as undriven, so an eqy answer is taken only where the mutated logic does not depend on them. Two rows (m24, m56) are waived with their reasons in `dv/mutants/mutants.tsv`.
- The zero-crossing timing detector is not offered for tracking.
- Frame sync follows one candidate at a time; the back-end note gives the time to lock from a Monte Carlo of its rules (52 packets worst case in 20,000 starts), not from a run.
- The tuning reset values in `sw/dh_demod_regs.h` and `doc/registers.rst` are copied by hand from the stage packages; `test-tb-regmap` checks them against the RTL.
- The stale-data runs restart one channel at one symbol rate. Samples that reach the equalizer after a restart within the same slot run on the old context, which the equalizer note does not specify.
- The simulator labels its random start-state option a trial in this release.
