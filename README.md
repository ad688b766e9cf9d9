# Dhahran-DEMOD

An eight-channel DVB-C demodulator in SystemVerilog. Each channel takes 12-bit complex baseband at 16 Msps, runs 16- to 256-QAM at 1.74 to 6.92 MBaud and delivers its own MPEG transport stream. All channels share one time-multiplexed datapath on a single 384 MHz clock, with each channel's state swapped in from SRAM slot by slot. The reference flow is ASAP7.

```
 AXIS in (I/Q, TDEST)
   |
   v
 input FIFOs -> decimator -> AGC -> interpolator -> derotator -> matched filter -> equalizer -> demapper
 scheduler      by 1, 2, 4   |      timing NCO      carrier NCO      |             and slicer      |
                             |          ^           and FLL          |                 |           |
                             |          |               ^            v                 |           |
                             |          +--------- timing detector <-+                 |           |
                             |                          +------- phase error ----------+           |
                             |                                                                     |
                             +-----> lock detectors -> acquisition sequencer -> loop controls     |
                                                                                                    |
   +------------------------------------------------------------------------------------------------+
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

- eight channels (`NUM_CHANNELS`, a power of two from 2 to 8) in fixed 48-cycle slots through one datapath, with per-stage context stores, drain windows, epoch gates on every stage input and loop post, and per-channel restart that leaves the other channels untouched
- input FIFOs of 64 samples per channel with a start watermark and a stated input cadence, drops and FIFO errors counted
- halfband decimation by 1, 2 or 4 with spectral inversion, a log-domain digital AGC with a built-in setpoint per order, a decimating Farrow interpolator with its modulo-1 timing NCO, a carrier NCO and derotator, a 41-tap folded SRRC matched filter with a built-in 0.15 set and one loadable set per channel
- blind acquisition in hardware: a per-channel sequencer steps AGC, timing and carrier frequency with the constant-modulus equalizer, then the carrier phase loop and decision-directed LMS, then frame sync, on lock detectors with hysteresis and time limits; loss of signal and a lasting loss of frame lock restart a channel automatically in its active mode
- a Gardner timing detector with its PI loop, a band-edge carrier frequency loop and a decision-directed phase loop (fourth-power error until LMS), gains programmable per channel as mantissa and shift, the detectors normalised per QAM order
- a 32-tap fractionally spaced equalizer with an optional decision-feedback section, constant-modulus and decision-directed LMS adaptation with fallback, and the slicer inside the stage
- a table-driven demapper with differential quadrant decoding, so a 90-degree carrier slip corrupts one symbol
- frame sync at every bit alignment with hysteresis and a group-index flywheel, a convolutional deinterleaver (I = 12, M = 17) that reports the packets a loss of lock discards, a per-channel packet ring, one shared RS(204,188) decoder, descrambling from a constant start state per group position, sync restoration, TEI and TUSER, and a round-robin output with per-channel credit
- an APB4 register file with staged modes, live settings and tuning, lock state per loop, sticky status with one interrupt, eight saturating counters per channel with snapshot, MER over a window of 2^N symbols, a 4,096-symbol constellation capture, and the constellation and coefficient tables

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

It runs `make lint elab`, then `make mutants` and `make test`. The tests need Python 3 with numpy, scipy and reedsolo, Verilator, slang, Verible and the tools named in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang at 8 and 2 channels, and a Verible format check |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | unit and top-level tests in parallel, closing with one "N passed, M failed" line; a listed known failure does not fail it |
| `make synth` | full-size synthesis at the ASAP7 slow corner, with flip-flop and multiplier counts |
| `make synth-margin` | the same synthesis aimed at 90% of the clock period, which shows every path within 10% of it |
| `make mutants` | the planted-fault runs of `dv/mutants/` (51 rows: 41 killed, 8 shown equivalent, 2 waived) |
| `make formal` | the SymbiYosys proofs of `formal/` (outside CI) |

## Measured results

Figures from the make targets named, on the eight-channel build. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once, with software writing only the mode, the ratio and the enable.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | 43.7 to 44.0 dB on all eight channels, at the slicer over 4,096 decisions after each channel's lock; the MER register's window of 1,024 symbols reads within 0.3 dB of it | `make test-tb-closed` |
| Transport-stream lock at the target conditions | within 50,000 symbols | first packet after 20,448 to 46,561 symbols on all eight channels, two of them after one automatic restart | `make test-tb-closed` |
| The same at -4,000 ppm and -10% | as above | 43.7 to 44.6 dB, first packet after 15,554 to 46,559 symbols, all eight channels, three after one automatic restart | `make test-tb-closed-mirror` |
| Blind pull-in over +-12% and +-4,000 ppm, 16-, 64- and 256-QAM, 1.74 and 6.92 MBaud | every channel within 50,000 symbols | seven of eight channels; the 16-QAM channel at 1.74 MBaud, -4,000 ppm and -12% has no packet within 50,000 symbols, so not met | `make test-tb-pullin` |
| Pre-RS SER in AWGN, loops closed, acquisition from reset | within 0.5 dB of theory at 1e-3 | not measured: not every channel acquires in AWGN, so not met | `make test-tb-ser-closed` |
| Pre-RS SER at the theoretical Es/N0 for 1e-3 plus 0.5 dB, loops open, no offsets (diagnostic) | at most 1e-3 | pooled over four channels and 276,000 symbols per order: 64-QAM 4.74e-4 (95% interval 3.96e-4 to 5.62e-4, 131 errors), 256-QAM 6.77e-4 (5.83e-4 to 7.81e-4, 187 errors), both met; the loss against theory is +0.02 dB and +0.24 dB | `make test-tb-ser` |
| MER, noiseless 256-QAM at 6.92 MBaud, no offsets, loops open (diagnostic) | (not the target conditions) | 38.8 to 43.2 dB | `make test-tb-mer` |
| MER register against the testbench's measure on the same symbols | within 0.3 dB | 0.02 dB noiseless, 29.82 to 29.92 dB against 29.76 to 29.90 dB at 30 dB Es/N0, with the exact error sum on every channel | `make test-tb-mer-reg` |
| Interpolator in-band error and rejection, worst over roll-off 0.11 to 0.4 and 2.05 to 4.6 samples per symbol | at most -45 dB, at least 35 dB | -48.0 dB, 48.0 dB | `make interp-study` |
| Multipliers wider than 8 by 8 | at most 96 | 74 | `make synth` |
| Flip-flops | at most 48,000 | 47,142 | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner | at least 0 | +13.6 ps, a synthesis estimate of wires, buffers and clock tree, not a layout | `make synth` |
| Setup slack with synthesis aimed at 90% of the period | every path within 10% of the period | +32.7 ps against the 90% aim, so met in the estimate | `make synth-margin` |

`make ci` ran in a clean clone with an empty HOME in 13 minutes on eight cores: lint, elaboration and every mutant row passed, and `make test` passed 42 runs, with the nine failing runs of the known-issues list below. Place and route (`make pnr`) has not been run, so no figure here comes from a layout.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. Every failing run is listed in `dv/known_failures.txt` and does not fail CI.

- `test-tb-pullin` fails: the 16-QAM channel at 1.74 MBaud, -4,000 ppm and -12% gets no EQ_DD within the PHASE time limit on its first acquisition, and its second ends after 50,000 symbols.
- The lock-time margin is thin: at the target conditions two of the eight channels (three in the mirror run) need one automatic restart, and the latest first packet comes at 46,561 symbols. About four in nine acquisitions that enter PHASE at the first timing-lock window fail to raise EQ_DD there, and the cause was not found.
- `test-tb-ser-closed` and `test-tb-ser-edge` fail: in AWGN not every channel acquires (the 64-QAM channels stay in PHASE), so the closed-loop SER target is not measured. `test-tb-ser-closed` also counts an input beat dropped at an automatic restart against its rule of no drops, although the interface counts such drops by design.
- `test-tb-ser`, the open-loop diagnostic, meets 1e-3 on its pooled 95% intervals, but 256-QAM shows a loss of +0.24 dB against theory (+0.15 to +0.34 dB), so the open-loop chain already spends about half of the 0.5 dB allowance at 256-QAM. It matches a noise floor near 43 dB at the slicer, of which the testbench transmitter's truncated pulse accounts for about 0.1 dB; the rest was not placed in a unit.
- `test-tb-agc-step` fails: a 20 dB step up costs 6 to 18 uncorrectable packets against the 4 that the AGC note allows, and can drop frame lock. Steps down ride through.
- `test-tb-echo` fails: with the echo profiles the channels do not reach transport-stream lock, because the fourth-power phase error is not usable before the equalizer converges on the echoes. The 30 dB MER of the equalizer note is therefore not shown.
- `test-tb-drift` and `test-tb-ratio-ends` fail because not every channel acquires in time (the 6.92 MBaud channel of `test-tb-ratio-ends` after 51,253 symbols).
- `test-tb-mode-load` passes: the seven loaded channels decide exactly as in a control run without the mode changes. The 0.2 dB rule is judged against the control, because the loaded channels' MER keeps rising for more than 400,000 symbols after lock (+0.11 to +0.28 dB between two windows of 200,000 symbols with no change at all, and still up to +0.08 dB when the first window starts 600,000 symbols after lock), so `test-tb-mode-load-long`, which judges it from one window to the next, fails on its control run for two of the seven channels.
- With no signal at all a channel is restarted for loss of signal again and again (36 restarts in one loss in `test-tb-los`). Once in TRACK, a loss of timing or carrier lock alone changes nothing until frame lock falls.
- The timing lock detector needs a window of 8,192 symbols, the longest wait in acquisition. A shorter window was not tried.
- Mutants m43 and m45 (sequencer) survive the runs that pass and are held pending in `make mutants`; no run yet checks a lock bit against posts inside the hysteresis band, or counts restart pulses per request.
- Not run: place and route, equivalence of a routed netlist, gate-level simulation, and the 90% line and branch coverage target. The unrepaired netlist of `make synth` reports -2.8 ns at the input FIFO register file's write-mask pins (ideal clock, wide nets not buffered), which was not analysed.
- The formal proofs run outside CI, and the scheduler and back-end proofs run at reduced sizes and mostly bounded (`formal/README.rst`). The proofs were last run on the build before the sequencer's last constants and the fourth-power phase error, which none of them reads.
- Six mutants are shown equivalent by a Yosys miter proved with ABC, and one (m15) by a SymbiYosys invariant and the arithmetic that follows from it, instead of eqy or mcy. Two are waived with their reasons in `dv/mutants/mutants.tsv`.
- The zero-crossing timing detector is not offered for tracking.
- Frame sync follows one candidate at a time; the back-end note gives the time to lock from a Monte Carlo of its rules (52 packets worst case in 20,000 starts), not from a run.
- CNT_DEINT_LOST is checked only in `test-tb-loss`, on two losses of a primed lock (11 packets each). Counter saturation is checked in the counter unit's own test (`test-ctrl-count`), with counts put into its storage near the limit, and not at the top level.
- The tuning reset values in `sw/dh_demod_regs.h` and `doc/registers.rst` are copied by hand from the stage packages; `test-tb-regmap` checks them against the RTL.
- A MER window that closes within a few cycles of an equalizer mode change can hold decisions of both modes.
- The stale-data runs restart one channel at 6.92 MBaud only. `test-tb-stale-lms` fails: with the equalizer in LMS and decision feedback, restart 96 of 128 (pulse phase 42, whose last old-epoch decision leaves 18 cycles after the pulse) differs from the cold start from its 10th decision on.
- The simulator labels its random start-state option a trial in this release.
