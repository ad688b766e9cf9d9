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
- halfband decimation by 1, 2 or 4 with spectral inversion, a log-domain digital AGC with a built-in setpoint per order that detects a level step of 5 dB or more up or 6 dB or more down by cumulative sums of the output power (a 20 dB step within 16 samples) and flags the step's tokens, holds its gear jumps and takes a level change of 1.5 dB over a few 64-sample windows as a held jump, and applies a live setpoint write in held moves of one eighth, a decimating Farrow interpolator with its modulo-1 timing NCO, a carrier NCO and derotator with a band-edge frequency loop, a 41-tap folded SRRC matched filter with a built-in 0.15 set and one loadable set per channel
- a Gardner timing detector that acquires on the derotator output through a fixed 9-tap shift-and-add low-pass, so timing closes beside the frequency loop, and tracks on the matched-filter output; its integrator is bounded by a programmable range, and a loop resting on the bound reloads the programmed ratio and is counted
- a carrier phase loop closed at a phase rotator in the equalizer, symbol by symbol: before LMS a decision-free detector in a wide and then a narrow gear, the plain fourth power at 16-, 64- and 256-QAM and at 32- and 128-QAM a ring-weighted fourth power (a signed weight per ring of |y|^2 read against the channel's own measured mean power, from a generated table, used only while that mean has settled within 0.1 dB and no level-step hold is up); a decision-free frequency term from the turn of successive fourth powers after constant modulus at every order, so a carrier that the band-edge loop leaves biased under echoes is still pulled in over +-6.25% of the symbol rate; the narrow gear entered only once the band-edge loop has been open for 511 loop symbols, from the wide gear's phase advance averaged over 128 symbols, with a settling step one shift wider at 32- and 128-QAM, and a good carrier verdict only after a trial of 511 symbols in which the narrow gear's figure holds (two shifts wider at 32- and 128-QAM for its first 256 symbols); the frequency integrator held after a fallback to constant modulus until the narrow gear returns; the decision-directed detector after the first 1,023 LMS symbols and kept through a constant-modulus spell of up to 127 symbols, such as the fallback after a frame-lock fall; during an AGC hold the loop is fed the mean of its recent errors, so it keeps following a carrier ramp; and its frequency term offloaded to the derotator only in LMS and slowly enough that converged echo taps follow
- carrier lock after the hand-over judged from the phase loop, with the band-edge loop report-only and restarting a channel only beyond about 8% of the symbol rate
- a 32-tap fractionally spaced equalizer whose forward taps run in both modes, with 8 feedback taps at T in decision-feedback mode, constant-modulus and decision-directed LMS adaptation with fallback, the feedback taps kept in use and frozen through a fallback while the phase loop holds its narrow gear, the forward taps adapting on the error rotated back, and the slicer inside the stage
- blind acquisition in hardware: a per-channel sequencer steps AGC, timing and carrier frequency with the constant-modulus equalizer, then LMS, then frame sync, on lock detectors with hysteresis and time limits set from a front-end budget of 20,000 symbols; the timing lock detector judges every slot on its last four sub-windows of 2,048 symbols
- every loop, lock detector and the MER window hold through a flagged level step, and through the AGC's held jumps and setpoint moves, and the span of the filters behind it, and in the hold's last 24 symbols a per-channel slicer gain restores the amplitude from the inner decisions, then leaks back at most 2^-16 a symbol as the taps take the correction over
- a level detector in the equalizer for the level errors that the AGC does not flag: after the phase loop's hand-over it averages the inner decisions' amplitude error and the outer decisions' overshoot against a threshold scaled by the channel's own noise and by a fast measure of the errors' spread, which a gain error does not raise, with the part that the phase loop's lag gives the inner errors taken out by the decisions' own turn, and on a drift holds the channel for 24 symbols and restores the slicer gain in the direction it found, bounded per symbol; a later flagged hold or a fallback to constant modulus returns the gain to its value before the first self-restore of a chain
- loss of signal on power at full gain or on an AGC gain risen more than a programmed margin (26 dB) above the gain held at transport-stream lock once transport-stream lock has fallen, so two level steps in quick succession on a locked channel raise none, with one restart and a wait in the AGC step until the power returns; a lasting loss of frame lock restarts a channel in its active mode
- a table-driven demapper with differential quadrant decoding, so a 90-degree carrier slip corrupts one symbol, and a table of 256 entries per channel that already holds the first quadrant of 1024-QAM
- frame sync at every bit alignment with hysteresis and a group-index flywheel, ready for the two bytes that a 10-bit symbol can end, a convolutional deinterleaver (I = 12, M = 17) that reports the packets a loss of lock discards, a per-channel packet ring, one shared RS(204,188) decoder, descrambling from a constant start state per group position, sync restoration, TEI and TUSER, and a round-robin output with per-channel credit
- an APB4 register file with staged modes, live settings and tuning, lock state per loop, sticky status with one interrupt, eight saturating counters per channel with snapshot, a timing-reload count, MER over a window of 2^N symbols that restarts at every equalizer mode change and leaves held symbols out, a 4,096-symbol constellation capture, and the constellation and coefficient tables; an APB transfer cut off by a block reset is refused with PSLVERR in the second cycle out of reset, so a requester that does not share the reset is never left waiting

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

`make test` leaves out 26 further seeds and scenarios (`LONG_TESTS` in the `Makefile`) and the runs that are too long for CI (`OUTSIDE_CI`). No planted-fault row names a run of `LONG_TESTS`, and on this release `make coverage-gain` found that none of them adds a line, branch or cover bin to `make coverage` and the runs that CI keeps. `make test-long` runs both lists: the closed-loop seeds 3 to 8 and their mirrors, the pull-in seeds 2 to 4, the cross-order pull-in seeds 2 and 3, the level-step seeds 2 to 4 of both order groups, the second probe seeds, the SER runs near the band edge and for the release, the noise-floor loss run, the Verilator trace run and the long mode-load run. Also outside CI: the whole mode sweep (`make test-tb-modes`; CI runs `test-tb-modes-ci`, runs 1 and 10, which hold every order and both equalizer modes), `make test-tb-restart-slot`, `make test-tb-reset-sweep`, the bounded proofs of `make formal`, the planted-fault proofs (`make mutants-proofs`), the detector studies (`make eq-ring`, `make eq-ring-echo`) and everything after synthesis.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang at 8 and 2 channels, and a Verible format check |
| `make elab` | the synthesis tool's check for latches, loops and undriven or multiply driven nets |
| `make test` | unit and top-level tests in parallel, closing with one "N passed, M failed" line; a run listed in `dv/known_failures.txt` fails it unless the run reaches its closing verdict and fails in exactly the checks listed for it, and a listed run that passes is named in the summary |
| `make test-long` | the runs of `make test` left out of CI, and the release SER runs |
| `make mutants` | the planted-fault runs of `dv/mutants/`, deliberate test bugs applied to copies |
| `make mutants-proofs` | the property proofs that show planted faults equivalent (outside CI) |
| `make formal`, `make formal-ci` | the SymbiYosys proofs of `formal/`; `formal-ci` adds their simulation runs |
| `make coverage` | line, branch and cover-bin coverage of the RTL in Verilator over the top-level and unit runs, per unit; fails on a unit below 90% of lines or branches or a cover bin never hit, where a listed miss (`COV_FLOORS` in `dv/tb/cover.mk`) fails below its own floor instead |
| `make noise-budget` | the fixed-error shares of the signal path at 1024-QAM on bit-true stage models, for the release and the proposed widths (outside CI) |
| `make synth` | full-size synthesis at the ASAP7 slow corner, with flip-flop and multiplier counts (outside CI) |
| `make synth-margin` | the same synthesis aimed at 90% of the clock period (outside CI) |
| `make pnr` | layout of the whole block from the netlist of `make synth` at both corners, summed up in `build/pnr/summary.txt` (outside CI) |
| `make equiv` | equivalence of the synthesized and routed netlists with the RTL (outside CI) |
| `make gate-sim`, `make gate-sim-one` | the trace and one-channel runs on the whole-block netlist from unknown values (outside CI) |

## Measured results

Every figure below was measured by the make target named, on the eight-channel build, on the RTL of release 1.0 unless its row names this build. This build differs from release 1.0 in the slicer's rounding helpers (proved equivalent to the release's module), the demapper's table of 256 entries per channel with its register window, the frame sync's second byte per symbol, which no order below 1024-QAM produces, the AGC's held jumps, level change, late moves and setpoint moves and its step sums, the equalizer's level detector with its spread gate, its turn correction and one restore period per chain of self-restores, the bounded slicer-gain leak, the phase loop's narrow-gear entry and trial, the hand-over kept through a short constant-modulus spell, the loop error mean fed through an AGC hold, the feedback kept through a fallback, the register file's refusal of an APB transfer cut off by a block reset, the port load and drive of both constraint files, and the layout's fixed floorplan. A row that names this build was measured on its final RTL, the layout, equivalence and gate-level rows included; a row that names an earlier build or release 1.0 was not repeated. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once, with software writing only the mode, the ratio and the enable. Each seed of the acquisition runs changes the data, the start phases and the channel start times.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | on this build 43.5 dB or more on all 64 acquisitions of eight seeds, at the slicer over 4,096 decisions after each channel's lock (release 1.0: 43.3 to 44.6 dB) | `make test-tb-closed`, `test-tb-closed-2` to `-8` |
| Transport-stream lock at the target conditions | within 50,000 symbols | on this build 64 of 64 acquisitions, none restarted, first packet after at most 20,451 symbols | the same |
| The same at -4,000 ppm and -10% | as above | on this build 64 of 64, none restarted, first packet after at most 20,448 symbols, MER 43.6 dB or more | `make test-tb-closed-mirror`, `-2` to `-8` |
| Front end, channel start to LOCK.EQ_DD, at the target conditions and mirrored (the plan's budget) | at most 20,000 symbols | on this build 128 of 128 acquisitions, at most 11,325 symbols | the sixteen runs above |
| Blind pull-in over +-12% and +-4,000 ppm, 16-, 64- and 256-QAM, 1.74 and 6.92 MBaud | every channel within 50,000 symbols | on this build 32 of 32 over four seeds, none restarted, front end at most 10,475 symbols, first packet after at most 18,819 symbols, MER 42.8 dB or more | `make test-tb-pullin`, `-2` to `-4` |
| The same with 32- and 128-QAM | every channel within 50,000 symbols, none restarted, front end within 20,000 symbols | met on this build: 32 of 32 over four seeds, none restarted, front end at most 11,471 symbols, first packet after at most 24,836 symbols, MER 43.2 dB or more (release 1.0 restarted 2 of the 16 128-QAM acquisitions at the PHASE limit) | `make test-tb-pullin-odd`, `-odd-2` to `-odd-4` |
| False lock, a LOCK.CARRIER or LOCK.EQ_DD rise that falls again before LOCK.TS, noiseless, 32- to 256-QAM, small and corner offsets | below 1e-9 per acquisition | not met, for LOCK.EQ_DD: on this build no LOCK.CARRIER event and 1 EQ_DD event (128-QAM, in FRAME) in 130 acquisitions of the four fixed-order runs (32 at 256-QAM, 32 at roll-off 0.11, 30 at 128-QAM, 36 at 32-QAM); in 384 acquisitions of the mixed-order runs (`-mixed-256` over `MIXED_SEED` 1 to 18, `-mixed-two` and `-lockdet-mixed` over 1 to 12) no LOCK.CARRIER event and 4 EQ_DD events, all at 256-QAM, against 22 and 11 on the build before the narrow gear's trial; the closed-loop and pull-in runs, which count such events but do not judge them, had 2 EQ_DD events in 128 256-QAM acquisitions and 1 LOCK.CARRIER event in 16 128-QAM acquisitions; every acquisition reached LOCK.TS within 50,000 symbols | `make test-tb-lockdet`, `-011`, `-128`, `-032`, `-lockdet-mixed`, `-mixed-two`, `-mixed-256` (`MIXED_SEED` as named) |
| Every cross of order, rate band (decimation 1, 2, 4), filter set (built-in 0.15 or loaded), spectral inversion and equalizer mode acquires blind | 120 crosses to transport-stream lock within 50,000 symbols, MER at least 38 dB, every packet equal to the model | on this build 120 of 120, one channel each, offsets differing per channel; first packet 9,173 to 23,363 symbols, MER 44.0 to 50.4 dB, none restarted (release 1.0: three first acquisitions restarted once) | `make test-tb-modes` (15 runs, outside CI); CI runs `test-tb-modes-ci` |
| Echo profiles from blind start, 64- and 256-QAM, linear and decision feedback, a noise burst forcing constant modulus on two channels | every channel to transport-stream lock within 50,000 symbols, MER of the equalizer note (30 dB where it gives one), return without a restart or a carrier lock event | not met on this build, by the long-profile acquisitions alone: every burst channel that locked is back within 12,000 symbols without a restart or a carrier lock event on transmitter seeds 1 to 8 of `test-tb-echo` (15 of 15) and in `test-tb-echo-64` (2 of 2); the long-profile channels reach no transport-stream lock within 50,000 symbols on seeds 2 (the decision-feedback burst channel), 4 and 6 (the linear one), and on seed 3 the linear long-profile channel holds LOCK.TS on a stream with uncorrectable packets and a gap of 52 packets; seeds 1, 5, 7 and 8 and `test-tb-echo-64` met | `make test-tb-echo`, `-echo-seed-2` to `-8`, `test-tb-echo-64` |
| The same at 32-QAM | as above | not met on this build on transmitter seeds 2 and 3, where the 32-QAM far-profile burst channel has clean decisions about 900 symbols after its burst and frame lock after about 6,500 but no transport-stream lock 12,000 symbols after it, without a restart or a carrier lock event; seeds 1 and 4 to 8 met, returns of 361 to 11,193 symbols | `make test-tb-echo-orders`, `-seed-2` to `-8` |
| The same at 128-QAM | as above | met on this build on its one seed: every channel reaches transport-stream lock, and both burst channels are back after 9,568 symbols without a restart or a carrier lock event (release 1.0: the linear long-profile channel stayed in PHASE) | `make test-tb-echo-128` |
| A clock and carrier ramp of 8,000 ppm and 10% of the symbol rate over 72,072 symbols on locked 256-QAM channels | no lock event, LOCK.TS held, no uncorrectable packet | met on this build: 8 of 8 seeds of the eight-channel run (32 channel ramps), 16 of 16 of the two-channel run and 8 of 8 of its variant from the first packet, no uncorrectable packet; one LOCK.TIMING first rise during a ramp (seed 6 of the variant, whose channel took LOCK.TS before LOCK.TIMING), which the run does not judge | `make test-tb-drift` (`DRIFT_SEED`), `test-tb-drift-two`, `-drift-two-first` |
| Frame-lock falls from broken sync bytes on locked 256-QAM channels, every FSYNC pair | LOCK.FRAME, LOCK.TS and LOCK.EQ_DD back within the back-end note's 52 packets, no restart, no other lock event | met on this build: 360 of 360 falls over `FALL_SEED` 1 to 60, back after 26 to 50 packets (median 36) | `make test-tb-fsync-fall` (`FALL_SEED`) |
| A noise burst of 500 symbols at the signal's power on a locked 64-QAM decision-feedback channel with echoes and a clean 256-QAM channel, two-channel build | both back in LOCK.EQ_DD and LOCK.TS within 12,000 symbols of the burst without a restart or a carrier lock event, then the MER of the equalizer note | not met on this build: 30 of 36 seeds (`BURST_TWO_SEED` 1 to 36) pass, no restart on any; the 256-QAM channel is not back on seeds 1 and 7 and back with a carrier lock event on seeds 17, 28 and 31, the 64-QAM channel not back on seed 19 | `make test-tb-burst-two` (`BURST_TWO_SEED`), `-burst-two-7` (a listed known failure) |
| Pre-RS SER in AWGN, loops closed, acquisition from reset | within 0.5 dB of theory at 1e-3 | 64-QAM +0.30 and +0.28 dB (95% intervals +0.25 to +0.34 and +0.23 to +0.32), 256-QAM +0.41 and +0.38 dB (+0.38 to +0.44 and +0.34 to +0.40), two transmitter seeds per order, 1,000 errors (64) and 2,000 errors (256) per point at three points around 1e-3; on this build +0.31 and +0.28 dB (64-QAM, +0.26 to +0.35 and +0.22 to +0.33) and +0.41 and +0.39 dB (256-QAM, +0.38 to +0.45 and +0.35 to +0.42), every interval inside 0.5 dB | `make test-tb-ser-release-64`, `-256` (outside CI) |
| The same near the bottom of the D = 2 band with full-band AWGN | as above | 64-QAM +0.34 dB (+0.25 to +0.42), 256-QAM +0.39 dB (+0.28 to +0.48) | `make test-tb-ser-edge-64`, `-256` (outside CI) |
| The same, about 250 errors per point (in CI) | as above | on this build 64-QAM +0.31 dB (+0.21 to +0.40), 256-QAM +0.40 dB (+0.30 to +0.49) | `make test-tb-ser-closed-64`, `-256` |
| 20 dB AGC level steps on locked 16- and 256-QAM channels, linear and decision feedback | no LOCK bit falls, at most 4 uncorrectable packets a step | met on this build: the four seeds pass, 128 channel steps, no lock event and no uncorrectable packet in a step window | `make test-tb-agc-step`, `-2` to `-4` |
| The same on 32- and 128-QAM at 6.92 and 1.74 MBaud, a step in constant modulus and a live setpoint write | as above, and no LOCK bit falls before lock after the step in constant modulus | met on this build on all four seeds (release 1.0 missed it on two), no uncorrectable packet in a step window and no symbol error after the setpoint writes | `make test-tb-agc-step-odd` (CI), `-odd-2` to `-odd-4` (outside CI) |
| Level steps of 1 to 15 dB down and back up on two locked 256-QAM channels, linear, two-channel build (the rule holds for every step of up to 20 dB, up or down) | no LOCK bit falls, at most 4 uncorrectable packets a step, no packet lost, no restart | not met on this build at 2 and 3 dB: over `STEP_SEED` 1 to 6 (eight steps a channel a run) 2 dB 90 of 96 windows (EQ_DD, frame and transport-stream lock fall on a step down on seeds 4 and 6, with 38 and 36 packets lost, and 8 uncorrectable packets on seed 3), 3 dB 95 of 96 (10 uncorrectable packets on a step down, seed 2), and the ladder of 1 to 20 dB on both channels at once, each step judged over 12,000 symbols, 166 of 168 (two 3 dB steps up with 10 and 7 uncorrectable packets, seeds 2 and 3), every step of 10, 15 and 20 dB met; 1, 1.5, 6, 10 and 15 dB pass on seed 1, and their other seeds were not run on this build; release 1.0's build met 0 of 64 at 1 and at 1.5 dB, 21 at 3 dB, 37 at 6 dB and 52 at 10 dB | `make test-tb-agc-step-256-1`, `-1p5`, `-2`, `-3`, `-6`, `-10`, `-15`, `-ladder` (`STEP_SEED=1` in CI), `-2-4` (seed 4, in CI, a listed known failure) |
| Steps of 1, 1.5, 3, 6 and 10 dB down and back up on both 256-QAM channels together, each judged over the 4,000 symbols after it, two-channel build | as above | not met on this build at 3 dB up: over seeds 1 to 10, 198 of 200 channel steps, both misses 3 dB steps up (14 uncorrectable packets with an EQ_DD fall on seed 8, 11 on seed 10), every other size and direction 20 of 20; over seeds 1 to 30, 596 of 600 | `make test-tb-agc-step-256-sizes` (seed 1), `-sizes-2` to `-10` (4 and 9 in CI, the others outside CI) |
| Steps of 3, 6 and 10 dB down and back up at 16- and 32-QAM, then 64- and 128-QAM, each judged over 12,000 symbols, two-channel build | as above | met on this build: over seeds 1 to 4, 96 of 96 channel steps | `make test-tb-agc-step-orders` (seed 1), `-orders-2` to `-4` (4 in CI, the others outside CI) |
| Live AGC setpoint writes on two locked channels, 256-QAM beside 32-, 64- or 128-QAM, down to -6 dB and up to the field's limit | no LOCK bit falls, no packet lost, at most 4 uncorrectable packets a write | met on this build: every window of every setpoint run over seeds 1 to 4 (112 windows in each 256-QAM pair run and 80 in each mixed-order run, writes of -4.5 and -6 dB included, which release 1.0's build failed on every seed), with the AGC trace compared through every write and exact | `make test-tb-agc-setpoint`, `-setpoint-slow`, `-setpoint-32`, `-64`, `-128` |
| APB transfers cut off by a block reset of 1 to 3 cycles, every kind of access, setup or access phase in the reset | completed within a bound and answered as the interface's Reset section gives, the next transfer served | met on this build: 252 of 252 accesses at eight and at two channels, each refused with PSLVERR in the second cycle out of reset; table writes cut in their access phase reached their table (allowed by the interface) | `make test-tb-apb-reset`, `-apb-reset-two`, `test-ctrl-apb` |
| Two 20 dB steps down within 13 ms on one channel | no false loss of signal | met on this build at 2, 6, 9 and 12 ms on 16- and 32-QAM | `make test-tb-agc-double` |
| Loss of signal, with and without a noise floor | one restart, then a wait, reacquisition within 50,000 symbols, other channels undisturbed | met on this build: one restart each, stream back within 16,955 and 16,955 symbols of the return | `make test-tb-los`, `test-tb-los-noise` |
| Every sequencer state change | reached and its outcome checked | on this build 17 of 17 in one run, with the PHASE- and FRAME-limit restarts within a frame of their programmed times | `make test-tb-seq-steps` |
| One-cycle block reset, and restarts at every phase of a channel's slot | every assertion holds, other channels bit-exact | a one-cycle reset passes, and at 48 offsets; 77 restarts of one channel across its slot left the other seven channels equal to a control run at every probe point and packet | `make test-tb-reset-short`, `test-tb-reset-sweep`, `test-tb-restart-slot` (the last two outside CI) |
| Interpolator in-band error and rejection, worst over roll-off 0.11 to 0.4 and 2.05 to 4.6 samples per symbol | at most -45 dB, at least 35 dB | -48.0 dB, 48.0 dB | `make interp-study` |
| Multipliers wider than 8 by 8 | at most 96 | 80 on this build, as on release 1.0, counting a product when both operands are wider than 8 bits; 154 when either operand is wider than 8 bits (the same report) | `make synth` |
| Flip-flops | at most 48,000 | 47,449 on this build (45,517 on release 1.0) | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner, synthesis estimate | at least 0 | +75.7 ps on this build with the port load and drive (worst path from the equalizer's retired-set flag into its feedback sum), +75.8 ps on release 1.0 without them | `make synth` |
| Setup slack with synthesis aimed at 90% of the period | every path within 10% of the period | +4.5 ps against the 90% aim on this build (+41.6 ps on release 1.0), so met in the estimate | `make synth-margin` |
| Layout of the whole block at 384 MHz after detailed route, on extracted wires, slow and fast corner, ports driven by a BUFx2 and loaded with 4 fF | every net routed, no DRC violation, no negative setup or hold slack | met on this build with a fixed die and fixed macro places and hold repaired to a 40 ps margin: 0 violations, every net routed, setup +84.2 ps and +303.7 ps, hold +44.4 ps and +24.7 ps at the slow and fast corner, 47,449 flip-flops, 53.8% utilization, 29.7 minutes on three cores; on the netlist of `make synth-margin` also 0 violations, setup +66.6 ps and +289.7 ps, hold +39.5 ps and +14.7 ps, but 4 max-slew violations (Known issues) | `make pnr` |
| Synthesized and routed netlist equal to the RTL | proved | proved on this build: the synthesized netlist and the routed netlist of the layout above equivalent to the RTL from a two-cycle reset, registers matched freely, the 29 macros compared at their pins (1,650 s and 416 s beside other runs) | `make equiv-synth`, `make equiv-routed` |
| Whole-block netlist from unknown values | passes a top-level run, every control output known after reset | met on this build's routed netlist: the trace run (153,302 cycles) passes with no port mismatch against the RTL, every control output known from cycle 20, and the one-channel run (1,160,546 cycles) carries 41 packets to the output with no mismatch (one with the transport error flag, the packet the test plants with nine byte errors) | `make gate-sim`, `make gate-sim-one` |
| Line and branch coverage of the RTL, assertion code left out | 90% of lines and 90% of branches in every unit | met on this build: 99.2% of lines (4,633 of 4,671) and 98.6% of branches (1,904 of 1,931), every unit at both, the AGC lowest at 93.3% and 92.2%, the equalizer and frame sync at 100% and 100%; 68 arms that end in a return are not counted by Verilator; 172 of 172 cover bins hit | `make coverage` |
| Proofs of isolation and ordering | every task proved, or bounded at its stated depth | 20 of 20 CI tasks pass on this build: the context store, the reads and writes of every stage with a context store (decimator, matched filter, interpolator, timing detector, AGC, derotator, equalizer), the sequencer's isolation at the shipped post counts (k-induction), the carrier mailbox and the scheduler's isolation without the sample data, all unbounded; the back end bounded at 48 cycles (first packet reached at step 44); the same properties pass in 24 simulation runs | `make formal-ci`; the bounded two-copy and scheduler tasks in `make formal` |
| Planted faults (deliberate test bugs on copies) | each killed, proved equivalent or waived, at most two waived | 109 rows over every unit on this build: 91 killed, 16 proved equivalent, 2 waived with their reasons (m24, m83), none held; the property proofs of m58, m93, m107, m120 and m121 pass on this build |  `make mutants`, `make mutants-proofs` |

`make ci` (`.ci/run`) passed on this build in a clean clone with an empty HOME on eight cores in 19 minutes (1,139 s), with no other run beside it: lint, elaboration, 91 planted faults killed and 18 survivors proved equivalent or waived, `make test` with 115 passing runs and the 4 failing runs of the known-issues list (`test-eq-converge`, `test-tb-lockdet-128`, `test-tb-agc-step-256-2-4`, `test-tb-burst-two-7`), each failing in its listed checks alone, `make coverage` and 20 of 20 proof tasks (715 s on two lanes). Release 1.0 passed it in 53 minutes, beside its layout.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. Every failing run is listed in `dv/known_failures.txt` with the failure lines it is known to print, and does not fail CI while it fails in those checks alone.

- Level steps of 2 and 3 dB on locked 256-QAM channels still miss the level-step rule on a few steps (Measured results). A 2 dB step down lies beyond the slicer-gain restore's reach (about 1.9 dB) and within the reach of neither step sum of the AGC, so the AGC takes it by its level change several 64-sample windows later, unflagged until then; on seeds 4 and 6 of `test-tb-agc-step-256-2` such a step drops EQ_DD, frame and transport-stream lock and loses 38 and 36 packets (seed 4 is the listed known failure `test-tb-agc-step-256-2-4`, seed 6 has no target of its own). Four of the five 3 dB misses over the seeds run are steps up, with 7 to 14 uncorrectable packets and one EQ_DD fall (`test-tb-agc-step-256-sizes-8` and `-10` are listed known failures outside CI); the AGC's rise sum finds a 3 dB step up after a median of 46 samples at 2.31 samples per symbol in `make agc-step-study`, and these misses were not traced. On the equalizer model (`eq_step steps 64`, 128 steps each way a size) steps of 1.5, 2, 3 and 6 dB down and 2 dB up miss the rule on one to three steps each, without an EQ_DD fall.
- LOCK.EQ_DD still rises and falls again before LOCK.TS at 128- and 256-QAM against the stated 1e-9 per acquisition: 1 in 30 acquisitions of `test-tb-lockdet-128` (a listed known failure), 4 in 384 of the mixed-order runs and 2 in 128 of the closed-loop runs, which count such events without judging them. In the closed-loop runs they fell in FRAME 1,544 and 1,779 symbols after the rise; in the two traced ones the fourth-power loop turned the constellation by 2 to 10 degrees in the last symbols before the phase detector's fixed hand-over at 1,023 LMS symbols while the taps held, and the hand-over then committed to wrong decisions. Not mended. LOCK.CARRIER fell again once, in 16 128-QAM acquisitions of the cross-order pull-in runs (`test-tb-pullin-odd-4`, 1.74 MBaud, -4,000 ppm and +12%), which do not judge it. A frame lock taken in constant modulus was lost again before LOCK.TS in 5 of the 384 mixed-order acquisitions; the runs count these frame-lock losses but do not fail on them, because no note states a rate for them.
- 1024-QAM is not built yet. The order code 5 is refused at a start, because the equalizer does not decide 1024-QAM. The demapper's table and 10-bit symbols and the frame sync's two bytes per symbol are in place, but no top-level run reaches them: the two-byte path is run only by its bench (`make test-fsync`, and its coverage build in `make coverage`), and that the deinterleaver takes two bytes of one channel 3 cycles apart is argued from its pipeline, not run.
- `test-tb-mode-load-long` has no failure lines in `dv/known_failures.txt` yet, so `make test-long` fails it. It prints its miss from `dv/scripts/mode_load_compare.py` without a failure tag or a closing verdict, so it would fail there even with them.
- `make coverage-gain` measured all 27 runs that had been moved to `make test-long` (20 of them by reasoning alone) on the RTL of release 1.0. Only `test-tb-pullin-odd-4`, then a known failure, added a point (the negative clamp of the timing integrator step, 2 lines and 1 branch), so it is back in `make test`; its gain was taken from its failing run, which the coverage model ran to its end with a raised error limit. It passes on this build, and `make coverage-gain` was not run again. No moved run has been run against a planted fault: each row of `dv/mutants/mutants.tsv` is tried against one run in CI only, and the claim rests on every row being killed there or held equivalent (m24 and m83 by reasoning).
- A new narrow gear of the phase loop runs a trial of 511 symbols before it posts a good carrier verdict, and returns to the wide gear if its figure has decayed; a failed trial costs about 1,022 symbols, and first packets now come up to about 1,600 symbols later than before the trial (within the target). The pass rule rests on the decay of the gear's figure and has no proven margin: the equalizer model still loses 1 narrow gear in about 550 runs at 128- and 256-QAM after a passed trial. Echo profiles heavier than those of the runs might fail trials repeatedly (not run).
- Under the long echo profile (-15 dB post-echo 6 symbols behind) 128-QAM acquires in neither equalizer mode on the model (0 of 16 seeds with either detector); `test-tb-echo-128` reaches transport-stream lock on every channel of its one seed on this build, which says little about the rate.
- The equalizer's level detector cannot tell a level error from the first symbols of a noise burst. On the equalizer model (`make eq-step-burst`) it triggers during 22 to 32 of 32 bursts of every 256-QAM row without echoes and on the in-span profile, and bursts of 18 and 24 dB make EQ_DD fall more often than with its triggers left out (equalizer note, Known limitations). On a clean channel during a carrier ramp of the rate of `test-tb-drift` the equalizer rides a flagged hold, but not a level step: on the model a step 5,000 symbols into the ramp loses EQ_DD in 32, 24, 17 and 12 of 32 runs at 1, 3, 6 and 10 dB (`make eq-step-ramp`), and no top-level run steps the level during a ramp.
- A setpoint write is applied in moves of one eighth, at most one every 17 gear updates, so a change of 20 dB takes about 45,000 AGC samples (about 20,000 symbols at 6.92 MBaud). Step rule 2 may fire during a held span on a steady signal (two such jumps were seen during a -3 dB write on 256-QAM, costing 2 uncorrectable packets, within the rule), and a cancelled step-down detection does not clear the quiet count (not run).
- A map or SRRC write cut off by a block reset may already have reached its table, although the transfer ends with PSLVERR (18 of 18 such writes did in `test-tb-apb-reset`), so software must write it again.
- `test-eq-converge` (one of eight data sequences at -39.1 dB of a level squared against -40 dB, 256-QAM with decision feedback) fails in the equalizer's model runs. The test runs LMS without the phase loop, so the first decisions are wrong and the feedback taps pick up content that leaves slowly; the sequence reaches -40.2 dB after 50,000 LMS symbols.
- `test-tb-mode-load-long` (outside CI) fails its condition that a run without a mode change moves the MER by at most 0.05 dB: on this build the control run moved by +0.09, +0.08 and +0.08 dB on channels 0, 6 and 7 between windows of 200,000 symbols, because the locked channels' MER keeps rising slowly. `test-tb-mode-load` therefore judges the 0.2 dB rule against a control run on the same samples.
- The mode sweep takes one channel and one seed per cross, so it shows that each cross can lock, not how often. On this build none of its 120 first acquisitions needed a restart; on release 1.0 three did, and a 256-QAM channel with roll-off 0.11 and decision feedback stayed at 22 to 23 dB in LMS until its restart (not traced). The equalizer note gives no MER per order, so every cross was judged against 38 dB.
- The echo and noise-burst runs on this build (Measured results): every burst channel of `test-tb-echo` seeds 1 to 8 and `test-tb-echo-64` that locked is back within 12,000 symbols without a restart or a carrier lock event. The misses are long-profile acquisitions (no transport-stream lock within 50,000 symbols on seeds 2, 4 and 6; `test-tb-echo-seed-2` and `-4` are listed known failures outside CI, seed 6 has no target of its own), the linear long-profile channel of seed 3, which holds LOCK.TS on a stream with uncorrectable packets and a gap of 52 packets (no check fails a LOCK.TS held on a stream the decoder cannot correct), and the 32-QAM far-profile burst channel of `test-tb-echo-orders` seeds 2 and 3, whose decisions are clean within about 900 to 1,400 symbols of the burst but whose frame sync and deinterleaver priming outlast the 12,000 symbols that the runs allow, less than the back-end note's 52 packets from clean decisions at 32-QAM (16,973 symbols). In `test-tb-burst-two` 6 of 36 seeds fail (8 on the build before these mends): on seeds 1 and 7 the 256-QAM channel has EQ_DD back after the burst but no frame lock, holds EQ_DD for about 9,400 symbols and then loses it and the carrier (`test-tb-burst-two-7`, a listed known failure in CI), on seed 19 the 64-QAM channel has no transport-stream lock 12,000 symbols after the burst, and on seeds 17, 28 and 31 the 256-QAM channel is back in time but with a carrier lock event; not traced. A fallback keeps the feedback taps, frozen, while the phase loop holds its narrow gear, so after a real change of the channel with the gear still narrow stale feedback stays applied until the gear goes wide or the frame timeout restarts the channel (no test). A burst that sends the gear wide clears the taps, and the channel returns as from a blind start.
- The timing integrator's bound catches a loop that wanders onto it, not a wrong rate inside it. The timing lock detector still reads the matched filter, so most front ends sit near 8,400 symbols. The check that a good verdict clears the count on the bound met only 4 clears of a nonzero count in `test-interp-loop`.
- The AGC's step sums leave the first samples of a step unflagged, more so since their thresholds were raised above the tails of the sums on a steady signal. In `make agc-step-study` (256-QAM, 400 steps a row) the median detection comes after 10 and 14 samples for +6 dB at 2.31 and 4.6 samples per symbol, 47 and 75 for -10 dB, 150 and 199 for -6 dB (at 4.6 samples per symbol only 196 of 400 within 256 samples, the rest left to the gear rules) and 16 for -20 dB. The false-detection rate on a steady signal is extrapolated from the tails of the sums, not measured: about 1e-13 to 1e-11 a sample, and for the step-up sum at 2.67 samples per symbol or fewer, whose threshold stays at 12 base powers so that a noise burst of the signal's power is flagged, about 3e-11 to 4e-10 a sample, one false detection every 3 to 30 minutes a channel at 16 Msps. A false detection is a flagged jump on its own window (up to 5.8 dB in the study) that the next gear update takes back. Noise, echoes and an adjacent channel were not counted.
- The loss-of-signal margin rule acts only once transport-stream lock has fallen. If lock falls for another reason while a level step has left the gain more than the margin above the held gain, the channel waits in AGC until software restarts it.
- Once in TRACK, a loss of timing or carrier lock alone changes nothing until frame lock falls.
- On the equalizer model one of 384 frame-lock falls on a clean 256-QAM channel leaves the decision error figure at 12,338 and loses EQ_DD (`make eq-fall`); the top-level runs (`test-tb-fsync-fall`, `FALL_SEED` 1 to 60) saw none in 360 falls. Not traced. In `test-tb-drift-two-first` seed 6 a channel took LOCK.TS before LOCK.TIMING, and LOCK.TIMING rose 975 symbols into the ramp; the run judges falls, not a first rise.
- The frequency-term gains after constant modulus are package constants, not registers. A fallback holds the phase loop's frequency until the narrow gear returns, so a carrier that moves during a fallback is not followed (the band-edge residual check restarts a channel past its limit); the re-entry time was not measured, because the model's forced fallbacks never left the narrow gear.
- The 32-QAM slicer amplitude restore's skip of a corner-clamped axis is not reached by the unit bench, and the top-level step runs met a corner input in the restore window once (before the skip was built).
- The weights of the ring table and the figures of the equalizer note come from `make eq-ring`; `make eq-ring-echo` was run by its author only.
- Planted faults m24 and m83 are waived on reasoning: m83 (every deinterleaver cell of a channel shifted up by one) is equivalent by the byte-spacing rule, but three proofs gave no answer. The equivalence proofs of m58, m93 and m107 must be rerun (`make mutants-proofs`, outside CI) whenever the equalizer changes; they pass on this build. The three planted-fault benches (`test-tb-derot-nco`, `test-tb-eq-gear`, `test-tb-eq-ring`) run one fixed case set on one seed.
- Proofs: the read-isolation properties name the read cycles of each stage as listed from the RTL by hand, and do not cover the matched filter's coefficient table, the timing detector's lock-sum table or the interpolator's timing mailbox. The two-copy proofs of the AGC, derotator and equalizer stay bounded (6, 10 and 31 steps, `make formal`), and the scheduler and back-end proofs run at reduced sizes, with a written argument, not a proof, that they stand for the shipped sizes (`formal/README.rst`).
- Layout margins: hold repair after clock tree synthesis stops at its buffer limit (65,587 buffers, -73.3 ps left on estimated wires) and the repair after global routing closes the rest, so a larger netlist or margin could leave hold short. On the netlist of `make synth-margin` four BUFx2 hold buffers drive slews of 453 to 472 ps against the 320 ps limit, and its fast-corner hold keeps 14.7 ps; the layout of `make synth` has no slew or capacitance violation (worst slew slack +46.1 ps, read by a one-off check of the final database at both corners), but `build/pnr/summary.txt` does not count slew, so it is read from the final report by hand. The synthesis estimate aimed at 90% of the period keeps only +4.5 ps. The port load (4 fF) and drive (BUFx2) are our choice for an integrating top, not taken from its specification. Port hold checks use one latency of the ports' virtual clock for both corners, so they are pessimistic. The platform's XOR and XNOR cells have conditional arcs that timing ignores at the fast corner (a warning of the timer), not analysed. The macros have one Liberty model for both corners, and the DRC count is the router's, without a separate DRC or LVS deck.
- The equivalence proofs hold from a reset of two cycles with registers matched freely, and the checker's glitch guard is best-effort. The gate-level runs were made on the routed netlist at one seed each.
- The zero-crossing timing detector is not offered for tracking.
- Frame sync follows one candidate at a time; the back-end note gives the time to lock from a Monte Carlo of its rules (52 packets worst case in 20,000 starts), not from a run.
- The tuning reset values in `sw/dh_demod_regs.h` and `doc/registers.rst` are copied by hand from the stage packages; `test-tb-regmap` checks them against the RTL.
- The restart-within-a-slot run restarts one channel with the loops open, and only about nine restarts per stage land in the slot with samples present. The stale-data runs restart one channel at one symbol rate.
- The simulator labels its random start-state option a trial in this release.
