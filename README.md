# Dhahran-DEMOD

An eight-channel DVB-C demodulator in SystemVerilog. Each channel takes 12-bit complex baseband at 16 Msps, runs 16- to 256-QAM at 1.74 to 6.92 MBaud and delivers its own MPEG transport stream. All channels share one time-multiplexed datapath on a single 384 MHz clock, with each channel's state swapped in from SRAM slot by slot. The reference flow is ASAP7.

```
 AXIS in (I/Q, TDEST)
   |
   v
 input FIFOs -> decimator -> AGC -> interpolator -> derotator -> matched filter -> equalizer -> demapper
 scheduler      by 1, 2, 4          timing NCO      carrier NCO       |             and slicer      |
                                        ^               ^             |                 |           |
                                        |               |             v                 |           |
                                        +--------- timing detector <--+                 |           |
                                                        +------- phase error -----------+           |
                                                                                                    |
   +------------------------------------------------------------------------------------------------+
   |
   v
 frame sync -> deinterleaver -> packet store <-> RS(204,188) decoder
                                    |
                                    v
                       descrambler and output arbiter -> AXIS out (188-byte packets, TDEST, TUSER)

 APB4 <-> registers, counters, status -> IRQ
```

## Features

What is built and runs at the top level:

- eight channels (`NUM_CHANNELS`, a power of two from 2 to 8) in fixed 48-cycle slots through one datapath, with per-stage context stores, drain windows and per-channel restart that leaves the other channels untouched
- input FIFOs of 64 samples per channel with a start watermark and a stated input cadence, drops and FIFO errors counted
- halfband decimation by 1, 2 or 4 with spectral inversion, a log-domain digital AGC, a decimating Farrow interpolator with its modulo-1 timing NCO, a carrier NCO and derotator, a 41-tap folded SRRC matched filter with a built-in 0.15 set and one loadable set per channel
- a 32-tap fractionally spaced equalizer with an optional decision-feedback section, constant-modulus and decision-directed LMS adaptation, and the slicer inside the stage
- a table-driven demapper with differential quadrant decoding, so a 90-degree carrier slip corrupts one symbol
- frame sync at every bit alignment with hysteresis and a group-index flywheel, a convolutional deinterleaver (I = 12, M = 17), a per-channel packet ring, one shared RS(204,188) decoder with per-channel counts, descrambling from a constant start state per group position, sync restoration, TEI and TUSER, and a round-robin output with per-channel credit
- an APB4 register file with staged modes, live settings, sticky status with one interrupt, saturating counters with snapshot, and the constellation and coefficient tables
- a timing detector with its PI loop filter, a carrier phase loop and the equalizer's adaptation, driven by software through the LOOPCTL register

Not built yet: the acquisition sequencer with loss-of-signal handling and automatic restart, the carrier frequency detector, MER measurement, the constellation capture and the transport-lock state. Their registers are specified in `doc/registers.rst` and read as zero.

## Documents

- `doc/interface.rst`: ports, input cadence, output, credit, reset, restart and the outcome where requests meet
- `doc/registers.rst` and `sw/dh_demod_regs.h`: the register map
- `doc/architecture.rst` and `doc/units/`: the datapath, context store, hazards and each unit
- `doc/design_review.rst`: the review findings and the test that covers each
- `doc/test_plan.rst`: the testbench, the reference model and every run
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
| `make test` | unit and top-level tests in parallel, closing with one "N passed, M failed" line |
| `make synth` | full-size synthesis at the ASAP7 slow corner, with flip-flop and multiplier counts |
| `make mutants` | the planted-fault runs of `dv/mutants/`: 27 killed, 7 shown equivalent, 2 waived of the 36 rows |
| `make formal` | the SymbiYosys proofs of `formal/` (outside CI) |

## Measured results

Figures from the make targets named, on the eight-channel build. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | 45.5 to 45.6 dB on the three channels that acquire (0, 1, 6), 20.0 to 21.5 dB on the other five, so not met | `make test-tb-closed` |
| Transport-stream lock at the target conditions | within 50,000 symbols | first packet after 18,817 to 25,338 symbols on channels 0, 1 and 6, no lock on the other five, so not met | `make test-tb-closed` |
| MER, noiseless 256-QAM at 6.92 MBaud, no offsets, loops open | (not the target conditions) | 38.9 to 43.5 dB | `make test-tb-mer` |
| Pre-RS SER at the theoretical Es/N0 for 1e-3 plus 0.5 dB, loops open, no offsets | at most 1e-3 | 64-QAM 3.3e-4 to 7.5e-4, 256-QAM 5.4e-4 to 9.6e-4 | `make test-tb-ser` |
| Multipliers wider than 8 by 8 | at most 96 | 72 | `make synth` |
| Flip-flops | at most 48,000 | 42,589 | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner | at least 0 | +1.5 ps, a synthesis estimate of wires, buffers and clock tree, not a layout | `make synth` |
| Interpolator in-band error and rejection at roll-off 0.15 | at most -45 dB, at least 35 dB | -49.8 dB, 49.7 dB | `make interp-study` |

`make ci` ran in a clean clone with an empty HOME in under five minutes on eight cores, with every run passing except `test-tb-closed`, which is a listed known issue. Place and route (`make pnr`) has not been run, so no figure here comes from a layout.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. The failing run is listed in `dv/known_failures.txt` and does not fail CI.

- `test-tb-closed` fails: at +4,000 ppm and 10% carrier offset only three of the eight channels acquire, so the MER and lock-time targets are not met. The carrier frequency detector and the acquisition sequencer are not built, and software steps the loops in that run.
- Not built: the acquisition sequencer with its lock detectors, loss-of-signal handling and automatic restart. LOCK reports frame lock only and TS_LOCK_FALL is never set.
- Not built: the carrier frequency detector, MER measurement and the 4,096-symbol constellation capture. Their registers read as zero.
- Not built: programmable loop gains and equalizer thresholds. The gains are constants in the RTL, and the carrier loop's are sized for 256-QAM, which leaves 16-QAM with a loop gain 17 times lower.
- The zero-crossing timing detector is not offered for tracking.
- The interpolator reaches only -20.1 dB in-band error and 19.3 dB rejection at roll-off 0.4 (`make interp-study`).
- Packets still inside the deinterleaver at a loss of frame lock are discarded without a count, because no counter port reaches the deinterleaver.
- Frame sync follows one candidate at a time, so re-lock on a live stream took 37 packets in `test-tb-loss`.
- The packet store holds a channel's ready low during any correction of that channel, and nothing bounds how often the output arbiter can pass it over then (found by reasoning, not seen in a run).
- Not run: place and route, equivalence of a routed netlist, gate-level simulation, and the 90% line and branch coverage target. The whole block meets 384 MHz in synthesis by only 1.5 ps, on an interpolator multiplier path.
- The formal proofs run outside CI, and the scheduler and back-end proofs run at reduced sizes and mostly bounded (`formal/README.rst`).
- The mutant table holds no row in the output stage. The first draw's line there changed before it was run, and the later draw over the back end took no line of it.
- Five mutants are shown equivalent by a Yosys miter proved with ABC instead of eqy or mcy, because eqy cannot prove designs that differ only in an unobserved reset value. Two are waived with their reasons in `dv/mutants/mutants.tsv`.
- Not run at the top level: the SER near the bottom of the D = 2 band with full-band AWGN, drifting clock offset, echoes, the channelizer's slot filter, and holding the loops through a 20 dB step with the loops closed.
- The delay from an event to its counter is not specified. A snapshot a few cycles after an input drop still read zero.
- The simulator labels its random start-state option a trial in this release.
