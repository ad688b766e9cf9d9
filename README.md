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
- a carrier phase loop closed at a phase rotator in the equalizer, symbol by symbol: before LMS a decision-free detector in a wide and then a narrow gear, the plain fourth power at 16-, 64- and 256-QAM and at 32- and 128-QAM a ring-weighted fourth power (a signed weight per ring of |y|^2 read against the channel's own measured mean power, from a generated table, used only while that mean has settled within 0.1 dB and no level-step hold is up); a decision-free frequency term from the turn of successive fourth powers after constant modulus at every order, so a carrier that the band-edge loop leaves biased under echoes is still pulled in over +-6.25% of the symbol rate; the narrow gear entered only once the band-edge loop has been open for 511 loop symbols, from the wide gear's phase advance averaged over 128 symbols, with a settling step one shift wider at 32- and 128-QAM; the frequency integrator held after a fallback to constant modulus until the narrow gear returns; the decision-directed detector after the first 1,023 LMS symbols, and its frequency term offloaded to the derotator only in LMS and slowly enough that converged echo taps follow
- carrier lock after the hand-over judged from the phase loop, with the band-edge loop report-only and restarting a channel only beyond about 8% of the symbol rate
- a 32-tap fractionally spaced equalizer whose forward taps run in both modes, with 8 feedback taps at T in decision-feedback mode, constant-modulus and decision-directed LMS adaptation with fallback, the forward taps adapting on the error rotated back, and the slicer inside the stage
- blind acquisition in hardware: a per-channel sequencer steps AGC, timing and carrier frequency with the constant-modulus equalizer, then LMS, then frame sync, on lock detectors with hysteresis and time limits set from a front-end budget of 20,000 symbols; the timing lock detector judges every slot on its last four sub-windows of 2,048 symbols
- every loop, lock detector and the MER window hold through a flagged level step, and through the AGC's held jumps and setpoint moves, and the span of the filters behind it, and in the hold's last 24 symbols a per-channel slicer gain restores the amplitude from the inner decisions, then leaks back at most 2^-16 a symbol as the taps take the correction over
- a level detector in the equalizer for the level errors that the AGC does not flag: after the phase loop's hand-over it averages the inner decisions' amplitude error and the outer decisions' overshoot against a threshold scaled by the channel's own noise and by a fast measure of the errors' spread, which a gain error does not raise, and on a drift holds the channel for 24 symbols and restores the slicer gain in the direction it found, bounded per symbol; a later flagged hold or a fallback to constant modulus returns the gain to its value before the first self-restore of a chain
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

Every figure below was measured by the make target named, on the eight-channel build, on the RTL of release 1.0 unless its row names this build. This build differs from release 1.0 in the slicer's rounding helpers (proved equivalent to the release's module), the demapper's table of 256 entries per channel with its register window, the frame sync's second byte per symbol, which no order below 1024-QAM produces, the AGC's held jumps, level change and setpoint moves, the equalizer's level detector and bounded slicer-gain leak, the phase loop's narrow-gear entry, the register file's refusal of an APB transfer cut off by a block reset, the port load and drive of both constraint files, the AGC's step sums, late moves and bounded first ramp update, the equalizer level detector's spread gate and its one restore period per chain of self-restores, and the layout's fixed floorplan. The level-step rows that name this build were measured on the build with the late moves; CI, synthesis and layout were not run on it. The AGC's step sums and the spread gate were built and measured apart, each on a build that held only one of them, and then merged. A row that names this build gives the figures of the build that held the change it measures (the AGC's runs on the step sums alone, the drift, echo and setpoint runs on the spread gate alone), and on the merged build only `make ci` and `make synth` were run. The layout, equivalence and gate-level rows give the build before both changes, and those runs were not repeated on this build. The rows that name release 1.0 were not repeated. The MER and lock-time targets are set for noiseless 256-QAM at 6.92 MBaud with +4,000 ppm clock offset and a carrier offset of 10% of the symbol rate on all eight channels at once, with software writing only the mode, the ratio and the enable. Each seed of the acquisition runs changes the data, the start phases and the channel start times.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| MER at the target conditions | at least 38 dB | on this build 43.7 dB or more on all 64 acquisitions of eight seeds, at the slicer over 4,096 decisions after each channel's lock (release 1.0: 43.3 to 44.6 dB) | `make test-tb-closed`, `test-tb-closed-2` to `-8` |
| Transport-stream lock at the target conditions | within 50,000 symbols | on this build 64 of 64 acquisitions, none restarted, first packet after at most 18,821 symbols | the same |
| The same at -4,000 ppm and -10% | as above | on this build 64 of 64, none restarted, first packet after at most 18,820 symbols, MER 43.7 dB or more | `make test-tb-closed-mirror`, `-2` to `-8` |
| Front end, channel start to LOCK.EQ_DD, at the target conditions and mirrored (the plan's budget) | at most 20,000 symbols | on this build 128 of 128 acquisitions, at most 11,729 symbols | the sixteen runs above |
| Blind pull-in over +-12% and +-4,000 ppm, 16-, 64- and 256-QAM, 1.74 and 6.92 MBaud | every channel within 50,000 symbols | on this build 32 of 32 over four seeds, none restarted, front end at most 10,253 symbols, first packet after at most 18,543 symbols, MER 42.5 dB or more | `make test-tb-pullin`, `-2` to `-4` |
| The same with 32- and 128-QAM | every channel within 50,000 symbols, none restarted, front end within 20,000 symbols | met on this build: 32 of 32 over four seeds, none restarted, front end at most 12,022 symbols, first packet after at most 21,500 symbols, MER 42.9 dB or more (release 1.0 restarted 2 of the 16 128-QAM acquisitions at the PHASE limit) | `make test-tb-pullin-odd`, `-odd-2` to `-odd-4` |
| False lock, a LOCK.CARRIER or LOCK.EQ_DD rise that falls again before LOCK.TS, noiseless, 32- to 256-QAM, small and corner offsets | below 1e-9 per acquisition | not met at 32-, 128- and 256-QAM and at roll-off 0.11: on this build 0 EQ_DD and 5 LOCK.CARRIER events in 131 acquisitions of the four fixed-order runs (none in 33 at 256-QAM and none in 36 at 32-QAM with roll-off 0.15, 4 in 30 at 128-QAM, 1 in 32 at roll-off 0.11); in 84 acquisitions of the mixed-order runs over `MIXED_SEED` 1 to 6, 8 acquisitions had an event (6 of the 17 at 128-QAM, a carrier fall in PHASE each, 1 of 23 at 32-QAM, a carrier fall in TRACK after a frame lock lost, 1 of 18 at 256-QAM, an EQ_DD fall in FRAME); in 72 acquisitions of the 256-QAM run over `MIXED_SEED` 1 to 6, 6 had an event (3 carrier falls in PHASE, 2 EQ_DD falls in FRAME each followed by a carrier fall, one of them restarted in FRAME, and 1 carrier fall in TRACK after a frame lock lost); every acquisition of the mixed runs reached LOCK.TS within 50,000 symbols; release 1.0's build counted 91 and 18 in 121 | `make test-tb-lockdet`, `-011`, `-128`, `-032`, `-lockdet-mixed`, `-mixed-two`, `-mixed-256` (`MIXED_SEED` 1 to 6) |
| Every cross of order, rate band (decimation 1, 2, 4), filter set (built-in 0.15 or loaded), spectral inversion and equalizer mode acquires blind | 120 crosses to transport-stream lock within 50,000 symbols, MER at least 38 dB, every packet equal to the model | 120 of 120, one channel each, offsets differing per channel; first packet 8,426 to 42,004 symbols, MER 42.6 to 50.2 dB; three first acquisitions were restarted once (two 128-QAM at the PHASE limit, one 256-QAM at the FRAME limit) | `make test-tb-modes` (15 runs, outside CI); CI runs `test-tb-modes-ci` |
| Echo profiles from blind start, 64- and 256-QAM, linear and decision feedback, a noise burst forcing constant modulus on two channels | every channel to transport-stream lock within 50,000 symbols, MER of the equalizer note (30 dB where it gives one), return without a restart or a carrier lock event | not met on this build: at 256-QAM every one of transmitter seeds 1 to 8 fails (release 1.0's build failed 7 of 8), the long-profile channels in 4 of 24 first acquisitions without transport-stream lock within 50,000 symbols and the long-profile burst channel back on 2 of 7 seeds (restarted on 4), while the far-profile burst channel came back on 8 of 8; at 64-QAM the far-profile burst channel is back in EQ_DD and frame lock but not transport-stream lock 12,000 symbols after its burst | `make test-tb-echo`, `-echo-seed-2` to `-8`, `test-tb-echo-64` |
| The same at 32-QAM | as above | not met on this build on transmitter seed 3, where the 32-QAM far-profile burst channel makes a carrier lock event after its burst and has no transport-stream lock 12,000 symbols after it; seeds 1, 2 and 4 met, every burst channel back within 12,000 symbols without a carrier event; seeds 5 to 8 were not run on this build | `make test-tb-echo-orders`, `-seed-2` to `-8` |
| The same at 128-QAM | as above | not met: in-span and far channels lock after 17,549 to 23,174 symbols at 40.0 to 44.0 dB, but the three long-profile channels never reach LMS, and the far burst channel has EQ_DD and frame lock but not transport-stream lock 12,000 symbols after its burst | `make test-tb-echo-128` |
| Pre-RS SER in AWGN, loops closed, acquisition from reset | within 0.5 dB of theory at 1e-3 | 64-QAM +0.30 and +0.28 dB (95% intervals +0.25 to +0.34 and +0.23 to +0.32), 256-QAM +0.41 and +0.38 dB (+0.38 to +0.44 and +0.34 to +0.40), two transmitter seeds per order, 1,000 errors (64) and 2,000 errors (256) per point at three points around 1e-3; on this build +0.30 and +0.29 dB (64) and +0.42 and +0.38 dB (256), every interval inside 0.5 dB | `make test-tb-ser-release-64`, `-256` (outside CI) |
| The same near the bottom of the D = 2 band with full-band AWGN | as above | 64-QAM +0.34 dB (+0.25 to +0.42), 256-QAM +0.39 dB (+0.28 to +0.48) | `make test-tb-ser-edge-64`, `-256` (outside CI) |
| The same, about 250 errors per point (in CI) | as above | 64-QAM +0.31 dB (+0.22 to +0.40), 256-QAM +0.44 dB (+0.34 to +0.53) | `make test-tb-ser-closed-64`, `-256` |
| 20 dB AGC level steps on locked 16- and 256-QAM channels, linear and decision feedback | no LOCK bit falls, at most 4 uncorrectable packets a step | met on this build: the four seeds pass, no lock event and no uncorrectable packet in a step window | `make test-tb-agc-step`, `-2` to `-4` |
| The same on 32- and 128-QAM at 6.92 and 1.74 MBaud, a step in constant modulus and a live setpoint write | as above, and no LOCK bit falls before lock after the step in constant modulus | met on this build on all four seeds (release 1.0 missed it on two), no uncorrectable packet in a step window and no symbol error on the setpoint writes | `make test-tb-agc-step-odd` (CI), `-odd-2` to `-odd-4` (outside CI) |
| Level steps of 1 to 15 dB down and back up on two locked 256-QAM channels, linear, two-channel build (the rule holds for every step of up to 20 dB, up or down) | no LOCK bit falls, at most 4 uncorrectable packets a step, no packet lost, no restart | not met at 3 dB down on this build: `-3` 158 of 160 windows on seeds 1 to 10 (a 3 dB step down with 8 and with 5 uncorrectable packets on seeds 2 and 8), the ladder of 1 to 20 dB on both channels at once, each step judged over 12,000 symbols, 278 of 280 on seeds 1 to 10 (3 dB down with 11 and 9 on seeds 4 and 8), `-6` and `-10` 64 of 64 each on seeds 1 to 4, `-1`, `-1p5` and `-15` 16 of 16 each on seed 1; no lock fall and no packet lost; the build before the AGC's late moves met 157 of 160 and 278 of 280 on the same seeds, with a lock fall and 37 packets lost on ladder seed 3; release 1.0's build met 0 of 64 at 1 and at 1.5 dB, 21 at 3 dB, 37 at 6 dB and 52 at 10 dB | `make test-tb-agc-step-256-1`, `-1p5`, `-3`, `-6`, `-10`, `-15`, `-ladder` (`STEP_SEED=1` in CI) |
| Steps of 1, 1.5, 3, 6 and 10 dB down and back up on both 256-QAM channels together, each judged over the 4,000 symbols after it, two-channel build | as above | met on this build: over seeds 1 to 10, 200 of 200 channel steps; the build before the AGC's late moves met 198 (seed 9: the 1.5 dB step up of channel 0 lost EQ_DD, frame and transport-stream lock and 39 packets, the 3 dB step up of channel 1 cost 5 uncorrectable packets) | `make test-tb-agc-step-256-sizes` (seed 1), `-sizes-2` to `-10` (4 and 9 in CI, the others outside CI) |
| Steps of 3, 6 and 10 dB down and back up at 16- and 32-QAM, then 64- and 128-QAM, each judged over 12,000 symbols, two-channel build | as above | met on this build: over seeds 1 to 4, 96 of 96 channel steps | `make test-tb-agc-step-orders` (seed 1), `-orders-2` to `-4` (4 in CI, the others outside CI) |
| Live AGC setpoint writes on two locked channels, 256-QAM beside 32-, 64- or 128-QAM, down to -6 dB and up to the field's limit | no LOCK bit falls, no packet lost, at most 4 uncorrectable packets a write | met on this build: every window of every setpoint run over seeds 1 to 4 (112 windows in each 256-QAM pair run and 80 in each mixed-order run, writes of -4.5 and -6 dB included, which release 1.0's build failed on every seed), with the AGC trace compared through every write and exact | `make test-tb-agc-setpoint`, `-setpoint-slow`, `-setpoint-32`, `-64`, `-128` |
| APB transfers cut off by a block reset of 1 to 3 cycles, every kind of access, setup or access phase in the reset | completed within a bound and answered as the interface's Reset section gives, the next transfer served | met on this build: 252 of 252 accesses at eight and at two channels, each refused with PSLVERR in the second cycle out of reset; table writes cut in their access phase reached their table (allowed by the interface) | `make test-tb-apb-reset`, `-apb-reset-two`, `test-ctrl-apb` |
| Two 20 dB steps down within 13 ms on one channel | no false loss of signal | met at 2, 6, 9 and 12 ms on 16- and 32-QAM | `make test-tb-agc-double` |
| Loss of signal, with and without a noise floor | one restart, then a wait, reacquisition within 50,000 symbols, other channels undisturbed | met: one restart each, stream back within 18,593 and 13,678 symbols of the return | `make test-tb-los`, `test-tb-los-noise` |
| Every sequencer state change | reached and its outcome checked | 17 of 17 in one run, with the PHASE- and FRAME-limit restarts within a frame of their programmed times | `make test-tb-seq-steps` |
| One-cycle block reset, and restarts at every phase of a channel's slot | every assertion holds, other channels bit-exact | a one-cycle reset passes, and at 48 offsets; 77 restarts of one channel across its slot left the other seven channels equal to a control run at every probe point and packet | `make test-tb-reset-short`, `test-tb-reset-sweep`, `test-tb-restart-slot` (the last two outside CI) |
| Interpolator in-band error and rejection, worst over roll-off 0.11 to 0.4 and 2.05 to 4.6 samples per symbol | at most -45 dB, at least 35 dB | -48.0 dB, 48.0 dB | `make interp-study` |
| Multipliers wider than 8 by 8 | at most 96 | 80 on this build, as on release 1.0, counting a product when both operands are wider than 8 bits; 154 when either operand is wider than 8 bits (the same report) | `make synth` |
| Flip-flops | at most 48,000 | 46,708 on this build (45,517 on release 1.0) | `make synth` |
| Setup slack at 384 MHz, ASAP7 slow corner, synthesis estimate | at least 0 | +91.6 ps on this build with the port load and drive (worst path from the equalizer's retired-set flag into its feedback sum), +75.8 ps on release 1.0 without them | `make synth` |
| Setup slack with synthesis aimed at 90% of the period | every path within 10% of the period | +54.9 ps against the 90% aim on this build (+41.6 ps on release 1.0), so met in the estimate | `make synth-margin` |
| Layout of the whole block at 384 MHz after detailed route, on extracted wires, slow and fast corner, ports driven by a BUFx2 and loaded with 4 fF | every net routed, no DRC violation, no negative setup or hold slack | not run on this build; on the build before the AGC's step sums and the spread gate met with a fixed die and fixed macro places: 0 violations, setup +50.1 ps and +318.5 ps, hold +23.4 ps and +10.8 ps at the slow and fast corner, 7.7 minutes; on the netlist of `make synth-margin` also 0 violations, setup +76.7 ps and +289.6 ps, hold +26.4 ps and +2.2 ps | `make pnr` |
| Synthesized and routed netlist equal to the RTL | proved | not run on this build; on the build before the AGC's step sums and the spread gate the synthesized netlist and the routed netlist of a layout try with 149 router violations (before the fixed floorplan) proved equivalent to the RTL from a two-cycle reset, registers matched freely, the 29 macros compared at their pins (919 s and 307 s beside other runs) | `make equiv-synth`, `make equiv-routed` |
| Whole-block netlist from unknown values | passes a top-level run, every control output known after reset | not run on this build; on the synthesized netlist of the build before the AGC's step sums and the spread gate and on the routed netlist of its layout try with 149 router violations the trace run (153,302 cycles) passes with no port mismatch against the RTL, every control output known from cycle 20; the one-channel run, which carries packets to the output, was not run on this build (it did not finish on release 1.0's netlists either, and last passed on an earlier build's synthesized netlist) | `make gate-sim`, `make gate-sim-one` |
| Line and branch coverage of the RTL, assertion code left out | 90% of lines and 90% of branches in every unit | met on this build: 99.5% of lines (4,419 of 4,442) and 98.9% of branches (1,806 of 1,826), every unit at both, the AGC lowest at 96.5% and 95.4%, the equalizer and frame sync at 100% and 100%; 58 arms that end in a return are not counted by Verilator; 170 of 170 cover bins hit (120 mode crosses, 17 sequencer steps, 11 corner cases, 14 single mode bins, 8 equalizer events of the equalizer bench) | `make coverage` |
| Proofs of isolation and ordering | every task proved, or bounded at its stated depth | 20 of 20 CI tasks pass: the context store, the reads and writes of every stage with a context store (decimator, matched filter, interpolator, timing detector, AGC, derotator, equalizer), the sequencer's isolation at the shipped post counts (k-induction), the carrier mailbox and the scheduler's isolation without the sample data, all unbounded; the back end bounded at 48 cycles (first packet reached at step 44); the same properties pass in 24 simulation runs | `make formal-ci`; the bounded two-copy and scheduler tasks in `make formal` |
| Planted faults (deliberate test bugs on copies) | each killed, proved equivalent or waived, at most two waived | 109 rows over every unit: 91 killed, 16 proved equivalent, 2 waived with their reasons (m24, m83), none held; the property proofs of m58, m93, m107, m120 and m121 pass on this build |  `make mutants`, `make mutants-proofs` |

`make ci` (`.ci/run`) passed on this build in a clean clone with an empty HOME on eight cores in 21 minutes (1,252 s), with no other run beside it: lint, elaboration, 91 planted faults killed and 18 survivors proved equivalent or waived, `make test` with 92 passing runs and the 10 failing runs of the known-issues list, each failing in its listed checks alone, `make coverage` and 20 of 20 proof tasks (769 s on two lanes). After that run the documents and the study program of `make eq-step` changed, and the level detector's two error bounds were folded into one function, which a miter proof of the module before and after showed equal (`make lint`, `make test-eq` and `make mutants-check` were run on it; CI, synthesis, layout and the equivalence runs were not repeated). After that the AGC's level-step tests changed: `make synth`, `make lint`, `make mutants-check`, the AGC's planted faults, `make formal-agc-ctx` and the top-level runs named in the test plan's level-step section were run on it, and CI, layout and the equivalence runs were not. Release 1.0 passed it in 53 minutes, beside its layout.

## Known issues

Each of these is a missed target, a missing feature or a weakness found by a test, a probe or by reasoning. Every failing run is listed in `dv/known_failures.txt` with the failure lines it is known to print, and does not fail CI while it fails in those checks alone.

- Steps down of 3 dB on locked 256-QAM channels still miss the level-step rule on a few steps: over seeds 1 to 10 two of 160 windows of `test-tb-agc-step-256-3` (8 and 5 uncorrectable packets, seeds 2 and 8) and two of 280 of `-ladder` (11 and 9, seeds 4 and 8) break it, with no lock fall and no packet lost. Such a step is within the reach of neither step sum of the AGC (D drifts up only below -5 dB), so the equalizer's level detector acts on it first and the AGC takes it by its level change after three or more 64-sample windows, unflagged until then, on the error of the window that carried its average over the threshold. On ladder seed 8 the step came while the AGC still held a remainder of -0.6 dB of an earlier 1.5 dB step that it had taken as a late move, so the level change came at the fourth window (AGC note, Limitations). CI runs seed 1, on which both runs pass, so these misses are not in `dv/known_failures.txt`. Steps of 6 and 10 dB met every window on seeds 1 to 4 and 15 dB on seed 1.
- Steps of 2 dB have no run in the project. With a copy of the testbench, outside the repository, that takes 2 dB steps in the course of `test-tb-agc-step-256-3`, seeds 1 to 4 met 59 of 64 windows on this build and 61 of 64 on the build before the AGC's late moves. Every miss follows a 2 dB step down: 11 uncorrectable packets on seed 1, and on seeds 2 and 4 EQ_DD, frame and transport-stream lock fall and 35 and 38 packets are lost (counted in the window of the next step); the build before misses seeds 1 (10) and 4 (the same lock fall). In the traced step (seed 2, channel 1) the equalizer's level detector triggered about 60 samples after the step, and the AGC's level change came 640 samples after it, because its 64-sample window errors averaged about 1.3 dB, under the 1.5 dB threshold, for nine windows. A step down of about 2 dB lies beyond the equalizer's restore (about 1.9 dB) and within the reach of neither step sum. Not traced further.
- At 1.5 dB the AGC and the equalizer's level detector both act on a step: the detector restores the step at its slicer within a few tens of symbols, and the AGC's level change can come thousands of samples later. The AGC takes such a late change as a held move of at most 0.5 dB and leaves the rest to its slow tracking, so for about 262,144 samples its gain stays about 1 dB off while the equalizer's slicer gain and taps hold the difference. On the equalizer model (`make eq-step`'s program, 48 steps a size and direction) the AGC rules of this build gave more uncorrectable packets than the rules before at 2 and 3 dB down (134 and 11 against 79 and 5, 4 and 1 steps over 4 against 2 and 1, two EQ_DD falls at 2 dB down against none) and fewer at 2 dB up (11 against 44); the model has no timing loop.
- LOCK.CARRIER and LOCK.EQ_DD rise and fall again before LOCK.TS at 256-QAM with roll-off 0.15 in the mixed 256-QAM run (6 of 72 acquisitions over `MIXED_SEED` 1 to 6, `test-tb-lockdet-mixed-256-2`, `-3`, `-5` and `-6` listed as known failures), although the fixed-order run `test-tb-lockdet` counts none in 33. EQ_DD fell in FRAME in 2 of them, and one of those channels was restarted in FRAME and reached LOCK.TS only at 38,206 symbols. A frame lock taken in constant modulus was lost in TRACK before LOCK.TS in 2 acquisitions of that run and in 1 of the mixed-order runs. The runs count these frame-lock losses but do not fail on them, because no note states a rate for them. None was traced.
- 1024-QAM is not built yet. The order code 5 is refused at a start, because the equalizer does not decide 1024-QAM. The demapper's table and 10-bit symbols and the frame sync's two bytes per symbol are in place, but no top-level run reaches them: the two-byte path is run only by its bench (`make test-fsync`, and its coverage build in `make coverage`), and that the deinterleaver takes two bytes of one channel 3 cycles apart is argued from its pipeline, not run.
- `test-tb-mode-load-long` has no failure lines in `dv/known_failures.txt` yet, so `make test-long` fails it. It prints its miss from `dv/scripts/mode_load_compare.py` without a failure tag or a closing verdict, so it would fail there even with them.
- `make coverage-gain` measured all 27 runs that had been moved to `make test-long` (20 of them by reasoning alone) on the RTL of release 1.0. Only `test-tb-pullin-odd-4`, then a known failure, added a point (the negative clamp of the timing integrator step, 2 lines and 1 branch), so it is back in `make test`; its gain was taken from its failing run, which the coverage model ran to its end with a raised error limit. It passes on this build, and `make coverage-gain` was not run again. No moved run has been run against a planted fault: each row of `dv/mutants/mutants.tsv` is tried against one run in CI only, and the claim rests on every row being killed there or held equivalent (m24 and m83 by reasoning).

- LOCK.CARRIER still rises and falls again before transport-stream lock at 128-QAM (4 in 30 acquisitions of `test-tb-lockdet-128`, 6 of the 17 128-QAM acquisitions of the mixed-order runs over six seeds) and once in 32 at roll-off 0.11 (`test-tb-lockdet-011`), against the stated 1e-9 per acquisition. In each traced event the narrow gear started in PHASE at a decision error figure of 16,600 to 20,000, the figure rose, and the gear was lost 450 to 1,135 symbols later with its frequency term nearly still, which reads as a phase that slips steadily. The cause is not found. The equalizer model, which has no band-edge loop or PHASE state, does not reproduce these losses, so no change could be tried on it first. No EQ_DD rise fell again in the 131 acquisitions of the fixed-order runs, and one did in the 84 of the mixed-order runs, at 256-QAM (`MIXED_SEED=6` of `test-tb-lockdet-mixed-two`, in FRAME), with one carrier fall at 32-QAM in TRACK after a lost frame lock on the same seed.
- Under the long echo profile (-15 dB post-echo 6 symbols behind) 128-QAM acquires in neither equalizer mode, on the model (0 of 16 seeds with either detector) as in `test-tb-echo-128`. The far-profile 128-QAM burst channel has EQ_DD and frame lock back but not transport-stream lock 12,000 symbols after its burst. 32-QAM passes every echo case (`test-tb-echo-orders`).
- The equalizer's level detector cannot tell a level error from the first symbols of a noise burst. On the equalizer model (`make eq-step-burst`, 32 bursts of 1,000 symbols a row) it triggers in 30 to 32 bursts of every 64- and 256-QAM row at 12 to 24 dB Es/N0 and in every 12 and 18 dB burst at 16-QAM, and 256-QAM bursts of 18 and 24 dB without echoes make EQ_DD fall 24 and 17 times against 5 and 0 with the triggers left out, with returns of up to 10,280 symbols against 7,329 (none late with the detector, one late without). Guards on the trigger that stopped this also broke the 2 dB step down on the model. On the same model one 1 dB step up in 32 costs 33 uncorrectable packets and an EQ_DD fall (`make eq-step`), where two self-holds drive the slicer gain to -5 dB and nothing reverts it; the top-level 1 dB runs met every window.
- A setpoint write is applied in moves of one eighth, at most one every 17 gear updates, so a change of 20 dB takes about 45,000 AGC samples (about 20,000 symbols at 6.92 MBaud). Step rule 2 may fire during a held span on a steady signal (two such jumps were seen during a -3 dB write on 256-QAM, costing 2 uncorrectable packets, within the rule), and a cancelled step-down detection does not clear the quiet count (not run).
- A map or SRRC write cut off by a block reset may already have reached its table, although the transfer ends with PSLVERR (18 of 18 such writes did in `test-tb-apb-reset`), so software must write it again.
- `test-eq-converge` (one of eight data sequences at -39.1 dB of a level squared against -40 dB, 256-QAM with decision feedback) fails in the equalizer's model runs. The test runs LMS without the phase loop, so the first decisions are wrong and the feedback taps pick up content that leaves slowly; the sequence reaches -40.2 dB after 50,000 LMS symbols.
- `test-tb-mode-load-long` (outside CI) failed on the build before its condition that a run without a mode change moves the MER by at most 0.05 dB (windows of 200,000 symbols moved by up to 0.09 dB, because the locked channels' MER keeps rising slowly); on this build it was stopped unfinished for time. `test-tb-mode-load` therefore judges the 0.2 dB rule against a control run on the same samples.
- The mode sweep takes one channel and one seed per cross, so it shows that each cross can lock, not how often. Three first acquisitions of it needed a restart and then locked inside the target: two 128-QAM channels at the PHASE limit and a 256-QAM channel with roll-off 0.11 and decision feedback at the FRAME limit, whose MER stayed at 22 to 23 dB in LMS (not traced). The equalizer note gives no MER per order, so every cross was judged against 38 dB.
- The echo runs with a noise burst miss at 256-QAM: every one of transmitter seeds 1 to 4 of `test-tb-echo` fails on this build, and every one of seeds 1 to 8 failed on the build before the level detector's spread gate (release 1.0's build failed 7 of 8). The figures below are from that build. On this build the level detector's triggers are not the cause of the seed 1 miss or of the `test-tb-echo-64` miss: with them forced off by a probe outside the repository both runs end the same way. The long-profile channels reach no transport-stream lock within 50,000 symbols in 4 of 24 first acquisitions (2 of 24 before), where LMS began just under `eq_enter` and converged only some of the time during the frequency offload, and the long-profile burst channel came back within 12,000 symbols on 2 of 7 seeds (restarted on 4), while the far-profile burst channel came back on 8 of 8 (burst returns over both channels 10 of 15, against 5 of 16 before). `test-tb-echo-64`'s far-profile burst channel has EQ_DD and frame lock but not transport-stream lock 12,000 symbols after its burst. `test-tb-echo-orders` passes on seeds 1, 2 and 4 and fails on seed 3 (32-QAM far-profile burst channel, no trigger of the level detector in the run). The linear mode on the long and far profiles (26 to 29 dB) has no figure in the equalizer note and is printed only. On `test-tb-echo-seed-3` the linear long-profile channel holds LOCK.TS at 26.3 dB with 77 of 95 packets uncorrectable, and no check fails a LOCK.TS held on a stream the decoder cannot correct.
- The timing integrator's bound catches a loop that wanders onto it, not a wrong rate inside it. The timing lock detector still reads the matched filter, so most front ends sit near 8,400 symbols. The check that a good verdict clears the count on the bound met only 4 clears of a nonzero count in `test-interp-loop`.
- The AGC's step tests leave the first samples of a step unflagged: in `make agc-step-study` a 20 dB step down is flagged on its 14th sample at 2.31 samples per symbol (16th above 2.67), a 10 dB step down up to its 26th and a 6 dB step up up to its 30th, and at D = 1 the correction starts 8 to 23 samples after the detecting one. On steady noiseless shaped QAM the tests fired up to 2.5e-7 times per sample (256-QAM at 4.0 samples per symbol, 4 in 1.6e7 samples), and each detection is a step jump on its own window (up to 5.8 dB in the study) that the next gear update takes back under a flag of 72 to about 100 samples; noise, echoes and an adjacent channel were not counted.
- The loss-of-signal margin rule acts only once transport-stream lock has fallen. If lock falls for another reason while a level step has left the gain more than the margin above the held gain, the channel waits in AGC until software restarts it.
- Once in TRACK, a loss of timing or carrier lock alone changes nothing until frame lock falls.
- `test-tb-drift` fails on seed 1 on this build, the merge of the AGC's step sums and the spread gate (channel 1 loses its locks during the ramp with 2 uncorrectable packets), although the build with the spread gate alone passed seeds 1 to 8; not traced. `test-tb-drift-two`, `-drift-two-first` and `test-tb-burst-two` pass on their CI seeds on this build; their other seeds were not run on it.
- `test-tb-fsync-fall` fails on this build: 2 of 252 frame-lock falls on clean 256-QAM (seeds 1 to 42, every FSYNC pair) are not back within the back-end note's 52 packets. On seed 1, the CI seed, frame sync never relocks while EQ_DD holds, and the frame timeout restarts the channel; on seed 5 LOCK.TS returns after 56 packets without a restart.
- The frequency-term gains after constant modulus are package constants, not registers. A fallback holds the phase loop's frequency until the narrow gear returns, so a carrier that moves during a fallback is not followed (the band-edge residual check restarts a channel past its limit); the re-entry time was not measured, because the model's forced fallbacks never left the narrow gear.
- The 32-QAM slicer amplitude restore's skip of a corner-clamped axis is not reached by the unit bench, and the top-level step runs met a corner input in the restore window once (before the skip was built).
- The weights of the ring table and the figures of the equalizer note come from `make eq-ring`; `make eq-ring-echo` was run by its author only.
- Planted faults m24 and m83 are waived on reasoning: m83 (every deinterleaver cell of a channel shifted up by one) is equivalent by the byte-spacing rule, but three proofs gave no answer. The equivalence proofs of m58, m93 and m107 must be rerun (`make mutants-proofs`, outside CI) whenever the equalizer changes. The three planted-fault benches (`test-tb-derot-nco`, `test-tb-eq-gear`, `test-tb-eq-ring`) run one fixed case set on one seed.
- Proofs: the read-isolation properties name the read cycles of each stage as listed from the RTL by hand, and do not cover the matched filter's coefficient table, the timing detector's lock-sum table or the interpolator's timing mailbox. The two-copy proofs of the AGC, derotator and equalizer stay bounded (6, 10 and 31 steps, `make formal`), and the scheduler and back-end proofs run at reduced sizes, with a written argument, not a proof, that they stand for the shipped sizes (`formal/README.rst`).
- Layout hold margin is thin: on the netlist of `make synth-margin` hold at the fast corner kept 2.2 ps, at a deinterleaver RAM write data pin (a 40 ps repair margin kept 15.6 ps there, not run on the netlist of `make synth`). A routing hot spot of the equalizer's context multiplexers (global route up to 108% of capacity there) left violations on one try and cleared on the others. The port load (4 fF) and drive (BUFx2) are our choice for an integrating top, not taken from its specification. Port hold checks use one latency of the ports' virtual clock for both corners, so they are pessimistic. The platform's XOR and XNOR cells have conditional arcs that timing ignores at the fast corner (a warning of the timer), not analysed. The macros have one Liberty model for both corners, and the DRC count is the router's, without a separate DRC or LVS deck.
- The equivalence proofs hold from a reset of two cycles with registers matched freely, and the checker's glitch guard is best-effort. The one-channel gate-level run (`make gate-sim-one`), which carries packets to the output port, did not finish on this build's netlists; it last passed on an earlier build's synthesized netlist.
- The zero-crossing timing detector is not offered for tracking.
- Frame sync follows one candidate at a time; the back-end note gives the time to lock from a Monte Carlo of its rules (52 packets worst case in 20,000 starts), not from a run.
- The tuning reset values in `sw/dh_demod_regs.h` and `doc/registers.rst` are copied by hand from the stage packages; `test-tb-regmap` checks them against the RTL.
- The restart-within-a-slot run restarts one channel with the loops open, and only about nine restarts per stage land in the slot with samples present. The stale-data runs restart one channel at one symbol rate.
- The simulator labels its random start-state option a trial in this release.
