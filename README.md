# Dhahran-DEMOD 1.0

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
- a Gardner timing detector that acquires on the derotator output through a fixed 9-tap shift-and-add low-pass, so timing closes beside the frequency loop, and tracks on the matched-filter output; its integrator is bounded by a programmable range, and a loop resting on the bound reloads the programmed ratio and is counted
- a carrier phase loop closed at a phase rotator in the equalizer, symbol by symbol: before LMS a decision-free detector in a wide and then a narrow gear, the plain fourth power at 16-, 64- and 256-QAM and at 32- and 128-QAM a ring-weighted fourth power (a signed weight per ring of |y|^2 read against the channel's own measured mean power, from a generated table, used only while that mean has settled within 0.1 dB and no level-step hold is up); a decision-free frequency term from the turn of successive fourth powers after constant modulus at every order, so a carrier that the band-edge loop leaves biased under echoes is still pulled in over +-6.25% of the symbol rate; the frequency integrator held after a fallback to constant modulus until the narrow gear returns; the decision-directed detector after the first 1,023 LMS symbols, and its frequency term offloaded to the derotator only in LMS and slowly enough that converged echo taps follow
- carrier lock after the hand-over judged from the phase loop, with the band-edge loop report-only and restarting a channel only beyond about 8% of the symbol rate
- a 32-tap fractionally spaced equalizer whose forward taps run in both modes, with 8 feedback taps at T in decision-feedback mode, constant-modulus and decision-directed LMS adaptation with fallback, the forward taps adapting on the error rotated back, and the slicer inside the stage
- blind acquisition in hardware: a per-channel sequencer steps AGC, timing and carrier frequency with the constant-modulus equalizer, then LMS, then frame sync, on lock detectors with hysteresis and time limits set from a front-end budget of 20,000 symbols; the timing lock detector judges every slot on its last four sub-windows of 2,048 symbols
- every loop, lock detector and the MER window hold through a flagged level step, and through the AGC's reacquire jump (a setpoint write or a slow change of 1.13 dB or more), and the span of the filters behind it, and in the hold's last 24 symbols a per-channel slicer gain restores the amplitude from the inner decisions, then leaks back as the taps and the AGC take the correction over
- loss of signal on power at full gain or on an AGC gain risen more than a programmed margin (26 dB) above the gain held at transport-stream lock once transport-stream lock has fallen, so two level steps in quick succession on a locked channel raise none, with one restart and a wait in the AGC step until the power returns; a lasting loss of frame lock restarts a channel in its active mode
- a table-driven demapper with differential quadrant decoding, so a 90-degree carrier slip corrupts one symbol
- frame sync at every bit alignment with hysteresis and a group-index flywheel, a convolutional deinterleaver (I = 12, M = 17) that reports the packets a loss of lock discards, a per-channel packet ring, one shared RS(204,188) decoder, descrambling from a constant start state per group position, sync restoration, TEI and TUSER, and a round-robin output with per-channel credit
- an APB4 register file with staged modes, live settings and tuning, lock state per loop, sticky status with one interrupt, eight saturating counters per channel with snapshot, a timing-reload count, MER over a window of 2^N symbols that restarts at every equalizer mode change and leaves held symbols out, a 4,096-symbol constellation capture, and the constellation and coefficient tables

## Documents

- `doc/interface.rst`: ports, input cadence, output, credit, reset, restart and the outcome where requests meet
- `doc/registers.rst` and `sw/dh_demod_regs.h`: the register map with reset values and access types
- `doc/architecture.rst` and `doc/units/`: the datapath, context store, hazards and each unit, the sequencer in `units/seq.rst` and the measurements in `units/meas.rst`
- `doc/layout.rst`: the layout, its constraints, timing exceptions and figures
- `doc/design_review.rst`: the review findings and the test that covers each
- `doc/test_plan.rst`: the testbench, the reference model, every run with its latest result, coverage and the netlist checks
- `formal/README.rst` and `dv/mutants/README.rst`: the proofs and the planted faults
- `tools/README.rst`: which tool runs each step, and their versions

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint elab`, then the proofs (`make formal-ci`) beside `make mutants` and `make test`, then `make coverage`. The tests need Python 3 with numpy, scipy and reedsolo (`.ci/run` installs them into a virtual environment under `build/`), Verilator, slang, Verible, SymbiYosys with its solvers and the tools named in `tools/README.rst`.

`make test` leaves out further seeds and scenarios that kill no planted fault and add no coverage point to the runs that CI keeps (`LONG_TESTS` in the `Makefile`), and the runs that are too long for CI (`OUTSIDE_CI`). `make test-long` runs both lists: the closed-loop seeds 3 to 8 and their mirrors, the pull-in seeds 2 to 4 of both order groups, the level-step seeds 2 to 4 of both order groups, the second probe seeds, the SER runs near the band edge and for the release, the noise-floor loss run, the Verilator trace run and the long mode-load run. Also outside CI: the whole mode sweep (`make test-tb-modes`; CI runs `test-tb-modes-ci`, runs 1 and 10, which hold every order and both equalizer modes), `make test-tb-restart-slot`, `make test-tb-reset-sweep`, the bounded proofs of `make formal`, the planted-fault proofs (`make mutants-proofs`), the detector studies (`make eq-ring`, `make eq-ring-echo`) and everything after synthesis.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang at 8 and 2 channels, and a Verible format check |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | unit and top-level tests in parallel, closing with one "N passed, M failed" line; a listed known failure does not fail it |
| `make test-long` | the runs of `make test` left out of CI, and the release SER runs |
| `make mutants` | the planted-fault runs of `dv/mutants/`, deliberate test bugs applied to copies |
| `make mutants-proofs` | the property proofs that show planted faults equivalent (outside CI) |
| `make formal`, `make formal-ci` | the SymbiYosys proofs of `formal/`; `formal-ci` adds their simulation runs |
| `make coverage` | line, branch and cover-bin coverage of the RTL in Verilator over the top-level and unit runs, per unit |
| `make synth` | full-size synthesis at the ASAP7 slow corner, with flip-flop and multiplier counts (outside CI) |
| `make synth-margin` | the same synthesis aimed at 90% of the clock period (outside CI) |
| `make pnr` | layout of the whole block from the netlist of `make synth` at both corners, summed up in `build/pnr/summary.txt` (outside CI) |
| `make equiv` | equivalence of the synthesized and routed netlists with the RTL (outside CI) |
| `make gate-sim`, `make gate-sim-one` | the trace and one-channel runs on the whole-block netlist from unknown values (outside CI) |

## Measured results

Figures from the make targets named, on the eight-channel build. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once, with software writing only the mode, the ratio and the enable. Each seed of the acquisition runs changes the data, the start phases and the channel start times.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | 43.3 to 44.6 dB on all 64 acquisitions of eight seeds, at the slicer over 4,096 decisions after each channel's lock, equal to the MER register over the same window | `make test-tb-closed`, `test-tb-closed-2` to `-8` |
| Transport-stream lock at the target conditions | within 50,000 symbols | 64 of 64 acquisitions, none restarted; first packet after 10,653 to 18,823 symbols | the same |
| The same at -4,000 ppm and -10% | as above | 64 of 64, none restarted, first packet after at most 18,817 symbols, MER 43.5 to 44.6 dB | `make test-tb-closed-mirror`, `-2` to `-8` |
| Front end, channel start to LOCK.EQ_DD, at the target conditions and mirrored (the plan's budget) | at most 20,000 symbols | 128 of 128 acquisitions, 4,912 to 10,680 symbols, no timing reload | the sixteen runs above, collected by `make acq-table` |
| Blind pull-in over +-12% and +-4,000 ppm, 16-, 64- and 256-QAM, 1.74 and 6.92 MBaud | every channel within 50,000 symbols | 32 of 32 over four seeds, none restarted, front end at most 9,747 symbols, first packet after at most 21,266 symbols, MER 42.7 to 44.7 dB | `make test-tb-pullin`, `-2` to `-4` |
| The same with 32- and 128-QAM | as above, without a restart | 32-QAM 16 of 16 without a restart; 128-QAM 9 of 16 within 50,000 symbols, 7 of them without a restart, so not met | `make test-tb-pullin-odd`, `-odd-2` to `-odd-4` |
| Echo profiles from blind start, 64- and 256-QAM, linear and decision feedback, a noise burst forcing constant modulus on two channels | every channel to transport-stream lock within 50,000 symbols, MER of the equalizer note (30 dB where it gives one), return without a restart or a carrier lock event | met at 256-QAM (lock after 13,748 to 20,263 symbols, MER 34.1 to 43.8 dB where the note gives a figure, bursts back after 8,845 and 10,649 symbols at 35.2 and 40.3 dB) and at 64-QAM (11,760 to 16,266 symbols, 32.9 to 43.8 dB, back after 8,123 and 10,468 symbols); one transmitter seed each | `make test-tb-echo`, `test-tb-echo-64` |
| The same at 32- and 128-QAM | as above | no 32- or 128-QAM channel reaches transport-stream lock, so not met | `make test-tb-echo-orders`, `test-tb-echo-128` |
| Pre-RS SER in AWGN, loops closed, acquisition from reset | within 0.5 dB of theory at 1e-3 | 64-QAM +0.31 dB (95% interval +0.22 to +0.40), 256-QAM +0.44 dB (+0.34 to +0.53), about 250 errors per point at three points per order | `make test-tb-ser-closed-64`, `-256` |
| The same near the bottom of the D = 2 band with full-band AWGN | as above | 64-QAM +0.34 dB, 256-QAM +0.39 dB | `make test-tb-ser-edge-64`, `-256` |
| Pre-RS SER at the theoretical Es/N0 for 1e-3 plus 0.5 dB, loops open, no offsets (diagnostic) | at most 1e-3 | 64-QAM 4.74e-4 (131 errors), 256-QAM 6.77e-4 (187 errors) | `make test-tb-ser` |
| MER, noiseless 256-QAM at 6.92 MBaud, no offsets, loops open (diagnostic) | (not the target conditions) | 38.8 to 43.2 dB | `make test-tb-mer` |
| 20 dB AGC level steps on locked 16- and 256-QAM channels, linear and decision feedback | no LOCK bit falls, at most 4 uncorrectable packets a step | 128 of 128 steps over four seeds, no lock event, no uncorrectable packet, at most 55 symbol errors in a step | `make test-tb-agc-step`, `-2` to `-4` |
| Loss of signal, with and without a noise floor | one restart, then a wait, reacquisition within 50,000 symbols, other channels undisturbed | met: one restart each, stream back within 18,593 and 13,678 symbols of the return | `make test-tb-los`, `test-tb-los-noise` |
| Interpolator in-band error and rejection, worst over roll-off 0.11 to 0.4 and 2.05 to 4.6 samples per symbol | at most -45 dB, at least 35 dB | -48.0 dB, 48.0 dB | `make interp-study` |
| Multipliers wider than 8 by 8 | at most 96 | 80 | `make synth` |
| Flip-flops | at most 48,000 | 44,730 | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner, synthesis estimate | at least 0 | +14.3 ps (worst path into the equalizer's feedback sum) | `make synth` |
| Setup slack with synthesis aimed at 90% of the period | every path within 10% of the period | +20.9 ps against the 90% aim, so met in the estimate | `make synth-margin` |
| Layout of the whole block at 384 MHz after detailed route, on extracted wires, slow and fast corner | every net routed, no DRC violation, no negative setup or hold slack | met: setup +46.5 ps (slow) and +303.9 ps (fast), hold +41.3 ps and +15.7 ps, total negative slack 0, every net routed, 0 DRC violations; core 136,327 um2 at 51.2% utilization, 380,923 standard cells, 44,730 flip-flops, 26 macros, 9.8 minutes on four cores | `make pnr` |
| Synthesized and routed netlist equal to the RTL | proved | both proved equivalent on this build, from a two-cycle reset, registers matched freely, the 26 macros compared at their pins | `make equiv-synth`, `make equiv-routed` |
| Whole-block netlist from unknown values | passes a top-level run, every control output known after reset | the trace run (153,302 cycles) passes on the synthesized and on the routed netlist with no port mismatch against the RTL, every control output known from cycle 20 | `make gate-sim` |
| Line and branch coverage of the RTL, assertion code left out | 90% of lines and 90% of branches in every unit | 99.7% of lines (4,067 of 4,079) and 98.9% of branches (1,640 of 1,658), every unit at 97% of its branches or more; 54 arms that end in a return are not counted by Verilator and are listed; 43 of 162 cover bins hit (9 of 11 corner cases, 8 of 17 sequencer steps, 14 of 14 single mode bins, 12 of 120 mode crosses) | `make coverage` |
| Proofs of isolation and ordering at two channels | every task proved or bounded at its stated depth | 17 of 17 tasks pass: context store (unbounded), scheduler order and isolation (bounded at 36 and 40 cycles, and unbounded without the sample data), back end (bounded at 48, first packet reached at step 44), sequencer isolation with the loss-of-signal wait (bounded at 12, reduced post counts), carrier mailbox (unbounded), the AGC, derotator and equalizer writing only their own channel's register set (unbounded); the same properties pass in 24 simulation runs | `make formal-ci` |
| Planted faults (deliberate test bugs on copies) | each killed, proved equivalent or waived, at most two waived | 94 rows (50 control, 44 datapath) over every unit: 76 killed, 11 proved equivalent, 1 waived, 6 survivors held pending | `make mutants` |

`make ci` (`.ci/run`) ran in a clean clone with an empty HOME on eight cores in 24 minutes: lint, elaboration, the 76 mutant rows it runs, 88 passing runs of `make test` with the 9 failing runs of the known-issues list, `make coverage` and 17 of 17 proof tasks passed. After that run only documents and the gate-level stand-in, which CI does not run, changed.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. Every failing run is listed in `dv/known_failures.txt` and does not fail CI.

- 128-QAM blind acquisition misses its target: over four seeds of `test-tb-pullin-odd`, 7 of 16 128-QAM acquisitions deliver no packet within 50,000 symbols and 2 more lock only after a restart, all in PHASE without EQ_DD. The fourth-power detector's self-noise at 128-QAM is about twice its slope. Selecting the (3, 3) ring reached EQ_DD less often than the present detector in a model trial (11 against 14 of 18), so it was not built, and the cross orders have no frequency term after constant modulus (review D5, not fixed).
- Under the echo profiles no 32- or 128-QAM channel reaches transport-stream lock (`test-tb-echo-orders`, `test-tb-echo-128`): without a frequency term after constant modulus the cross orders keep the band-edge loop's echo bias.
- The echo runs use one transmitter seed per case, so each echo MER figure is one acquisition. The long-profile decision-feedback channel comes back from its noise burst after about 10,500 symbols against a 12,000-symbol window, and missed that window on one build before the timing revision. The linear mode on the long and far profiles (26 to 29 dB) has no figure in the equalizer note and is printed only.
- `test-tb-lockdet` and `test-tb-lockdet-011` fail: 2 and 1 LOCK.CARRIER rises and 3 and 1 LOCK.EQ_DD rises fell again before transport-stream lock in 34 and 33 acquisitions, against stated false-lock rates of 1e-9. Since the hand-over LOCK.CARRIER follows the phase loop's gear. The build with the EQ_DD hand-over delay alone had no such EQ_DD rise in 33 acquisitions; the cause on the merged build was not traced. The samples of about 190 verdicts can show a stated rate of 1e-9 only not grossly exceeded, never met.
- `test-eq-converge` (one of eight data sequences at -39.1 dB of a level squared against -40 dB, 256-QAM with decision feedback) fails in the equalizer's model runs.
- `test-tb-mode-load-long` (outside CI) fails its condition that a run without a mode change moves the MER by at most 0.05 dB: windows of 200,000 symbols still move by up to 0.09 dB, because the locked channels' MER keeps rising slowly. `test-tb-mode-load` therefore judges the 0.2 dB rule against a control run on the same samples.
- The closed-loop SER of 256-QAM is 0.44 dB from theory, with a 95% interval reaching 0.53 dB, on one seed.
- The timing integrator's bound catches a loop that wanders onto it, not a wrong rate inside it. The timing lock detector still reads the matched filter, so most front ends sit near 8,400 symbols.
- The slicer amplitude restore was not measured at 1.74 MBaud or on 32- and 128-QAM. At 32-QAM a corner-clamped decision can be read by it as an inner level. Its leak stops once the gain is within 2^-8 of one.
- The AGC flags a step down on the 12th to 16th low sample, so up to 15 samples before the flag are not held, and at D = 1 its correction starts only at the slot's end, 16 to 31 samples after the step. Its false-detection rate (2.3e-7 per sample on 64-QAM at 4.6 samples per symbol) and the cancel rule of a step down were measured only in models outside the repository.
- The held gain of the loss-of-signal rule follows the AGC at 1.5 dB per ms while transport-stream lock holds, so at the lowest rates it can follow the noise by about 1 dB before lock falls, and two 20 dB steps within about 13 ms can raise a false loss of signal (by reasoning). The sequencer and the timing detector's level-step hold have no unit testbench.
- A block reset must be held low for two cycles (`doc/interface.rst`). With one cycle every register resets, but five concurrent assertions read the state of before the reset in the cycle it rises and fail; they were not rewritten.
- Once in TRACK, a loss of timing or carrier lock alone changes nothing until frame lock falls.
- During the drift run the MER falls to 30.9 dB with no lock event or symbol error; the specification gives no MER there.
- The frequency-term gain after constant modulus is a package constant, not a register. The band-edge loop's bias under each echo profile was not measured cleanly; a probe with the term off gave 0.1 to 5.7% of the symbol rate at the slicer, mixed with what the unlocked wide gear held.
- Mutants m58 and m59 (phase loop: a slot boundary inside an update, a lock figure exactly on the gear's exit threshold), m66 and m67 (derotator: the NCO advance in the cycle the offload changes its frequency, the carrier detector's first verdict), m83 (every deinterleaver cell of a channel shifted up by one, inside the channel's words) and m93 (the offload post's epoch one stage early) survive their runs and are held pending. m83 and m93 look equivalent by reasoning, but no proof closed (m83's sequential proof gave no answer in 1,200 s).
- The two-copy proofs of the AGC, derotator and equalizer stop at 6 to 31 steps, so no proof shows that a slot reads only its own channel's set; the proofs show where writes land, and the isolation of reads rests on simulation. The sequencer proof uses 2 AGC posts to lose signal and 2 to lock instead of 16 and 4, and the scheduler and back-end proofs run at reduced sizes (`formal/README.rst`).
- Layout: hold at the fast corner keeps 15.7 ps. One latency of the ports' virtual clock serves both corners, so port hold checks are pessimistic. The platform's XOR and XNOR cells have conditional arcs that timing ignores at the fast corner (a warning of the timer), not analysed. The macros have one Liberty model for both corners, and the DRC count is the router's, without a separate DRC or LVS deck.
- The equivalence proofs hold from a reset of two cycles with registers matched freely, and the checker's glitch guard is best-effort. The one-channel gate-level run, which carries packets to the output port, was run on an earlier build's synthesized netlist only (`make gate-sim-one`).
- The synthesis estimate leaves 14.3 ps at the equalizer's feedback sum, which adds seven complex products of 16 by 5 bits in one stage.
- The zero-crossing timing detector is not offered for tracking.
- Frame sync follows one candidate at a time; the back-end note gives the time to lock from a Monte Carlo of its rules (52 packets worst case in 20,000 starts), not from a run.
- The tuning reset values in `sw/dh_demod_regs.h` and `doc/registers.rst` are copied by hand from the stage packages; `test-tb-regmap` checks them against the RTL.
- The stale-data runs restart one channel at one symbol rate. Samples that reach the equalizer after a restart within the same slot run on the old context, which the equalizer note does not specify.
- The simulator labels its random start-state option a trial in this release.
